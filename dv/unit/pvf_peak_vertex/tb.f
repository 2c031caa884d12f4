rtl/lpw_pvf_pkg.sv
rtl/lpw_pvf_peak.sv
rtl/lpw_pvf_vertex.sv
dv/unit/tb_unit_pkg.sv
dv/unit/pvf_peak_vertex/tb_pvf_peak_vertex.sv
