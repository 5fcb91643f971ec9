rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/common/cmn_rst_sync.sv
rtl/qei/qei_pkg.sv
rtl/qei/qei_input_cond.sv
rtl/qei/qei_filter.sv
rtl/qei/qei_decoder.sv
rtl/qei/qei_counter.sv
rtl/qei/qei_index.sv
rtl/qei/qei_compare.sv
rtl/qei/qei_unit_timer.sv
rtl/qei/qei_capture.sv
rtl/qei/qei_regs.sv
rtl/qei/qei.sv
