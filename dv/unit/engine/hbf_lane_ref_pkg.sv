package hbf_lane_ref_pkg;

  import hbf_geom_pkg::*;

  `include "hbf_delay_ref_imports.svh"

  // set while the delays come from the delay reference instead of the
  // synthetic rule, with the event's line of this engine as reference line
  bit geometry;
  int geometry_line;

  // delay in 1/16 sample, sub-phase and directivity of the reference line
  function automatic int geometry_delay(input int channel, input int depth, output int subphase,
                                        output bit dir_ok);
    int index;
    int frac;
    int facing;
    int distance;
    hbf_ref_delay(geometry_line, depth, channel, index, frac, facing, distance);
    subphase = frac % 8;
    dir_ok = (facing != 0);
    return index * 16 + frac / 8;
  endfunction

  // lane delay in 1/16 sample, sub-phase in 1/128 sample and directivity
  function automatic int lane_delay(input line_setup_t setup, input int channel, input int depth);
    int centre;
    int focal;
    int subphase;
    bit dir_ok;
    if (geometry) return geometry_delay(channel, depth, subphase, dir_ok);
    centre = int'(setup.ap_center0 >>> 16);
    focal = (setup.focal_sample != 0 && depth >= int'(setup.focal_sample))
        ? 16 * (int'(setup.focal_jump) - 2) : 0;
    return int'(setup.diff2[19:0]) + 15 * depth + 3 * (channel - centre) * (channel - centre)
        + focal;
  endfunction

  function automatic int lane_subphase(input int channel, input int depth);
    int subphase;
    bit dir_ok;
    if (geometry) begin
      void'(geometry_delay(channel, depth, subphase, dir_ok));
      return subphase;
    end
    return (3 * channel + 5 * depth) % 8;
  endfunction

  function automatic bit lane_dir_ok(input int channel, input int depth);
    int subphase;
    bit dir_ok;
    if (geometry) begin
      void'(geometry_delay(channel, depth, subphase, dir_ok));
      return dir_ok;
    end
    return ((channel + depth) % 11) != 3;
  endfunction

  function automatic int apod_weight(
      input longint center0, input longint center_step, input longint half_step,
      input longint depth, input int elements, input int element, const ref int window[256]);
    longint centre;
    longint half;
    longint offset;
    longint mant;
    longint seed;
    longint correction;
    longint recip;
    longint index;
    int count;
    int k;
    int shift;
    count  = (elements > 128) ? 128 : elements;
    centre = center0 * 256 + depth * center_step;
    half   = depth * half_step;
    if (half > longint'(count) * (1 << 23)) half = longint'(count) * (1 << 23);
    if (half < (1 << 23)) half = 1 << 23;
    k = 0;
    for (int b = 0; b < 40; b++) begin
      if ((half >> b) != 0) k = b;
    end
    shift = k - 15;
    mant = half >> shift;
    seed = (longint'(1) << 23) / (129 + 2 * ((mant >> 9) % 64));
    correction = (longint'(1) << 17) - ((mant * seed) >> 15);
    recip = (seed * correction) >> 16;
    offset = longint'(element) * (1 << 24) - centre;
    if (element >= count || offset > half || offset < -half) return 0;
    index = (((offset >>> shift) * recip) >>> 24) + 128;
    if (index < 0) index = 0;
    if (index > 255) index = 255;
    return window[int'(index)];
  endfunction

  // inside the aperture, whatever the window entry
  function automatic bit apod_inside(input longint center0, input longint center_step,
                                     input longint half_step, input longint depth,
                                     input int elements, input int element);
    longint centre;
    longint half;
    longint offset;
    int count;
    count  = (elements > 128) ? 128 : elements;
    centre = center0 * 256 + depth * center_step;
    half   = depth * half_step;
    if (half > longint'(count) * (1 << 23)) half = longint'(count) * (1 << 23);
    if (half < (1 << 23)) half = 1 << 23;
    offset = longint'(element) * (1 << 24) - centre;
    return element < count && offset <= half && offset >= -half;
  endfunction

  function automatic int interp(const ref int coef[2][17][8], input int set, input int frac,
                                input int data[8]);
    longint low;
    longint high;
    longint scaled;
    int phase;
    int sub;
    phase = frac / 8;
    sub   = frac % 8;
    low   = 0;
    high  = 0;
    for (int t = 0; t < 8; t++) begin
      low += longint'(coef[set][phase][t]) * longint'(data[t]);
      high += longint'(coef[set][phase+1][t]) * longint'(data[t]);
    end
    scaled = (longint'(8 - sub) * low + longint'(sub) * high + 32768) >>> 16;
    if (scaled > 32767) return 32767;
    if (scaled < -32768) return -32768;
    return int'(scaled);
  endfunction

endpackage
