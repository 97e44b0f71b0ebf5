cfg/small/lbo_cfg_pkg.sv
-F lbo_units.f
