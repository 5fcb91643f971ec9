// Configuration of the wide block proof: every channel and trip input the
// map has room for, a dead time of 2, cycle-by-cycle trips out of reset;
// any other CFG field keeps its default.
package pwm_top_formal_pkg;
  function automatic pwm_pkg::pwm_cfg_t wide_cfg();
    pwm_pkg::pwm_cfg_t cfg;
    cfg = pwm_pkg::PWM_CFG_DEFAULT;
    cfg.num_ch = pwm_pkg::MAX_CH;
    cfg.num_trip = pwm_pkg::MAX_TRIP;
    cfg.min_dead = 2;
    cfg.trip_ost_en = 8'h00;
    cfg.trip_cbc_en = 8'hFF;
    cfg.trip_async_en = 8'h00;
    return cfg;
  endfunction

  localparam pwm_pkg::pwm_cfg_t CFG_WIDE = wide_cfg();
endpackage
