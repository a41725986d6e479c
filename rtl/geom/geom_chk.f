rtl/geom/hbf_geom_chk.sv
rtl/geom/hbf_geom_issue_chk.sv
rtl/geom/hbf_geom_collect_chk.sv
rtl/geom/hbf_geom_line_chk.sv
rtl/geom/hbf_geom_bind.sv
