import "DPI-C" function void hbf_ref_probe(
  int kind,
  int count,
  int pitch,
  int radius
);
import "DPI-C" function void hbf_ref_element(
  int e,
  int x,
  int z,
  int nx,
  int nz
);
import "DPI-C" function void hbf_ref_event(
  int tx_mode,
  int lines,
  int samples,
  int fs_khz,
  int sound_mps,
  int line_pos0,
  int line_pos_step,
  int steer0,
  int steer_step,
  int tx_origin_x,
  int tx_source_x,
  int tx_source_z,
  int tx_angle,
  int delay_offset,
  int fnum,
  int dir_cos
);
import "DPI-C" function void hbf_ref_setup(
  int l,
  output longint diff2,
  output int first_bound,
  output int focal_sample,
  output int focal_jump,
  output int entry,
  output int ap_center0,
  output int ap_center_step,
  output int ap_half
);
import "DPI-C" function void hbf_ref_rx_seed(
  int l,
  int block,
  int e,
  output longint resid,
  output longint diff1,
  output int distance,
  output longint proj,
  output int pstep
);
import "DPI-C" function void hbf_ref_tx_seed(
  int l,
  int block,
  output int plane,
  output longint resid,
  output longint diff1,
  output int distance,
  output longint base
);
import "DPI-C" function void hbf_ref_delay(
  int l,
  int n,
  int e,
  output int index,
  output int frac,
  output int dir_ok,
  output int distance
);
import "DPI-C" function int hbf_ref_true_delay(
  int l,
  int n,
  int e,
  output real delay
);
