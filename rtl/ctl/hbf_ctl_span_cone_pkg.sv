package hbf_ctl_span_cone_pkg;

  // element reads of the directivity bisections, two per cycle
  localparam int unsigned CONE_READS = 2;

  // an element index of a directivity range, -1 to 128
  localparam int unsigned CONE_INDEX_W = 9;

endpackage
