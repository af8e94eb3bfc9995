rtl/pkg/mlh_pkg.sv
rtl/regs/mlh_regmap_pkg.sv
rtl/router/mlh_coinc_pkg.sv
rtl/regs/mlh_regs_check.sv
rtl/regs/mlh_regs.sv
+incdir+dv/unit/regs
