rtl/pkg/gx_pkg.sv
rtl/cfg/gx_cfg_err.sv
rtl/cfg/gx_cfg_regs.sv
dv/common/gx_cfg_tb.sv
