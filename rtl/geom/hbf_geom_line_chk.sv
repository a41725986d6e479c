module hbf_geom_line_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic event_multiply,
    input logic ray_multiply,
    input logic base_take,
    input logic ray_port_take,
    input logic cordic_start,
    input logic cordic_busy,
    input logic scale_pending,
    input logic half_pending,
    input logic half_start,
    input logic focal_start,
    input logic focal_pending,
    input logic aperture_start
);

  // shared multiplier and element port
  a_multiplier_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(event_multiply && ray_multiply))
  else $error("hbf_geom_line: event constants and ray stage on the multiplier in one cycle");

  a_port_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(base_take && ray_port_take))
  else $error("hbf_geom_line: base item and ray stage on the element port in one cycle");

  // only a new event may cut off a rotation in flight
  a_cordic_free :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_start && !start |-> !cordic_busy)
  else $error("hbf_geom_line: CORDIC started while busy");

  // shared dividers
  a_narrow_free :
  assert property (@(posedge clk) disable iff (!rst_n) aperture_start |-> !scale_pending)
  else $error("hbf_geom_line: aperture division started during the scale division");

  a_wide_free :
  assert property (@(posedge clk) disable iff (!rst_n) focal_start |-> !half_pending)
  else $error("hbf_geom_line: focal division started during the half-step division");

  a_half_alone :
  assert property (@(posedge clk) disable iff (!rst_n) half_start |-> !focal_pending)
  else $error("hbf_geom_line: half-step division started during a focal division");

  a_starts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && aperture_start) &&
                                                      !(half_start && focal_start))
  else $error("hbf_geom_line: two starts on one divider");

endmodule
