rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/common/cmn_rst_sync.sv
rtl/snslink/snslink_pkg.sv
rtl/snslink/snslink_crc.sv
rtl/snslink/snslink_timing.sv
rtl/snslink/snslink_tx.sv
rtl/snslink/snslink_sampler.sv
rtl/snslink/snslink_check.sv
rtl/snslink/snslink_trigger.sv
rtl/snslink/snslink_result.sv
rtl/snslink/snslink_regs.sv
rtl/snslink/snslink.sv
