`ifndef BTM_PTP_GRID_MODEL_SVH
`define BTM_PTP_GRID_MODEL_SVH

  // the fields of a generator pulse that the time base uses, so that the model needs no ptp package
  typedef struct {
    bit [31:0] label;
    bit [31:0] grid_label;
    bit [31:0] period;
    bit [8:0] phase;
    bit [24:0] delta;
    bit signed [29:0] remainder;
    bit [31:0] addend;
    bit step;
    bit synchronized;
  } ptp_grid_pulse_t;

  // interval contexts of the time base in ptp mode
  class btm_ptp_grid_model;
    bit recip_valid;
    bit [31:0] recip_addend;
    logic [56:0] recip;
    int unsigned recip_count;

    function new();
      clear();
    endfunction

    // a change of the time source forms the reciprocal again at the next pulse
    function void clear();
      recip_valid = 0;
      recip_addend = '0;
      recip = '0;
      recip_count = 0;
    endfunction

    // addend in force in units of 2^-32 ns a cycle
    static function wide_t addend_units(input bit [31:0] addend);
      return (wide_t'(2) <<< 32) + wide_t'({96'h0, addend});
    endfunction

    // R = floor(2^94 / (25 A))
    static function logic [56:0] reciprocal(input bit [31:0] addend);
      wide_t quotient;
      quotient = (wide_t'(1) <<< 94) / (wide_t'(25) * addend_units(addend));
      return quotient[56:0];
    endfunction

    // base tick of 62.5 us of ptp time in 2^-48 periods
    static function logic [TickLenW-1:0] tick_length(input logic [56:0] r);
      wide_t value;
      value = (wide_t'(15_625) * wide_t'({71'h0, r}) + (wide_t'(1) <<< 15)) >>> 16;
      return value[TickLenW-1:0];
    endfunction

    // remainder p of a step in 2^-32 periods, signed
    static function wide_t remainder_frac(input bit signed [29:0] p, input logic [56:0] r);
      return (wide_t'(p) * wide_t'({71'h0, r}) + (wide_t'(1) <<< 33)) >>> 34;
    endfunction

    // crossing position from the crossing cycle's counters and delta
    static function logic [63:0] crossing(input bit [31:0] period, input bit [8:0] phase,
                                          input bit [24:0] delta);
      wide_t df, t;
      df = (wide_t'({103'h0, delta}) * wide_t'({96'h0, PhaseToFrac})) >>> 24;
      t = (wide_t'({96'h0, period}) <<< 32) + wide_t'({119'h0, phase}) * wide_t'({96'h0, PhaseToFrac}) -
          df;
      return t[63:0];
    endfunction

    // the context of one generator pulse, with the configuration active after it
    function interval_ctx_t context_of(input ptp_grid_pulse_t pulse, input cfg_t cfg, input bit epoch,
                                    input servo_cfg_t servo);
      interval_ctx_t ictx;
      wide_t position;

      if (!recip_valid || recip_addend != pulse.addend) begin
        recip = reciprocal(pulse.addend);
        recip_addend = pulse.addend;
        recip_valid = 1;
        recip_count++;
      end

      position = wide_t'({64'h0, crossing(pulse.period, pulse.phase, pulse.delta)}) -
          remainder_frac(pulse.remainder, recip);

      ictx = '0;
      ictx.position = position[63:0];
      ictx.tick_length = tick_length(recip);
      ictx.drift = '0;
      ictx.slew = '0;
      ictx.slew_rate = servo.slew_rate;
      ictx.slew_limit = servo.slew_limit;
      ictx.base_ticks = BaseTicksW'(16 * int'(cfg.pulse_period_ms));
      ictx.label = epoch ? cfg.epoch_label : pulse.label;
      ictx.generation = cfg.generation;
      ictx.run = cfg.run;
      ictx.epoch = epoch;
      ictx.locked = pulse.synchronized;
      ictx.holdover = 0;
      ictx.step = pulse.step;
      return ictx;
    endfunction

    // local position of base offset kf (16 fraction bits), drift and slew being zero
    static function logic [63:0] position_at(input interval_ctx_t ictx, input wide_t kf);
      wide_t sum;
      sum = wide_t'({64'h0, ictx.position}) + ((kf * wide_t'({72'h0, ictx.tick_length})) >>> 32);
      return sum[63:0];
    endfunction
  endclass

`endif
