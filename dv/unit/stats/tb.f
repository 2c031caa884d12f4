rtl/lpw_pkg.sv
rtl/lpw_tables_pkg.sv
rtl/macros/fakeram_512x8.sv
rtl/lpw_reset_sync.sv
rtl/lpw_ram_1p.sv
rtl/lpw_recip10_rom.sv
rtl/lpw_hist.sv
rtl/lpw_stats_scan.sv
rtl/lpw_stats_arith.sv
rtl/lpw_pu_stats.sv
dv/unit/tb_unit_pkg.sv
dv/unit/stats/tb_stats_ref_pkg.sv
dv/unit/stats/tb_stats.sv
