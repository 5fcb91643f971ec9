rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/common/cmn_rst_sync.sv
rtl/brake/brake_pkg.sv
rtl/brake/brake_filter.sv
rtl/brake/brake_cmd_in.sv
rtl/brake/brake_seq.sv
rtl/brake/brake_readback.sv
rtl/brake/brake_tpulse.sv
rtl/brake/brake_heartbeat.sv
rtl/brake/brake_fault.sv
rtl/brake/brake_regs.sv
rtl/brake/brake.sv
