rtl/lpw_jet_pkg.sv
rtl/lpw_sort_list.sv
rtl/lpw_jet_sorter.sv
dv/unit/tb_unit_pkg.sv
dv/unit/jet_sorter/tb_jet_sorter.sv
