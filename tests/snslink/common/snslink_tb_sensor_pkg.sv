// Sensor model of the snslink benches: an SPI slave of any CPOL and CPHA
// that shifts out a frame plan's bit stream with an output delay of whole
// clocks plus half a clock, captures MOSI at its sampling edges and injects
// the plan's fault; it acts once a cycle, in the middle of the cycle (on
// the registered SCK and CS of that cycle), and drives MISO there.
package snslink_tb_sensor_pkg;

  typedef enum int unsigned {
    ANSWER_NORMAL,   // the stream, bit by bit
    ANSWER_STUCK_0,  // MISO held low through the frame
    ANSWER_STUCK_1,  // MISO held high through the frame
    ANSWER_SILENT    // MISO left at the line's idle level (no sensor)
  } answer_t;

  // What the plan does to its frame, and what the block must report.
  typedef enum int unsigned {
    FAULT_NONE,        // clean frame: ok, the data and CRC sent
    FAULT_WARN,        // clean with a warning bit: ok and sens_warn
    FAULT_FLIP,        // bit flips in covered bits or the CRC field: crc_err
    FAULT_STUCK,       // MISO stuck (stuck_hi / stuck_lo, or timeout)
    FAULT_SILENT,      // no answer (stuck at the idle level, or timeout)
    FAULT_NO_START,    // acknowledge only, no start bit: timeout
    FAULT_LATE_START,  // start bit after the window: timeout
    FAULT_SENS_ERR,    // sensor error bit set: sens_err
    FAULT_MISALIGNED   // wrong CPHA or a delay outside the window: no claim
  } fault_e;

  localparam int unsigned NUM_FAULTS = 9;

  class frame_plan;
    fault_e fault;
    answer_t answer;
    bit cpol;
    bit cpha;
    int unsigned delay;
    bit stream[$];
    // Intended frame word (after the fault for flips and sensor bits), its
    // CRC as the sensor computed it, and the flags the block must raise.
    logic [63:0] data;
    logic [15:0] crc;
    bit want_ok;
    bit want_crc_err;
    bit want_timeout;
    bit want_stuck_hi;
    bit want_stuck_lo;
    bit want_sens_err;
    bit want_sens_warn;
    // SCK periods the frame must have (0: not claimed).
    int unsigned want_periods;
    // Its timing registers (H, SU, HO, GP) and COMP, noted at the accept.
    int unsigned half;
    int unsigned setup;
    int unsigned hold;
    int unsigned gap;
    int unsigned comp;
    bit cpha_reg;
    bit cpol_reg;
    bit start_en_reg;
    // MOSI the sensor expects (command word and its CRC), if checked.
    bit mosi_expected[$];
    longint unsigned id;
    // The bench deposits an upset into this frame that leaves its last
    // sample unreachable (Architecture, The last bit): a timeout verdict
    // once the timing generator is ready and no sample is on its way.
    bit orphan;
    // What the sensor saw of this frame on the pins.
    bit mosi_bits[$];
    longint unsigned edge_cycles[$];
    bit edge_leading[$];
    bit edge_level[$];  // SCK after each edge
    longint unsigned cs_fall_cycle;
    longint unsigned cs_rise_cycle;
    bit closed;
  endclass

  class snslink_tb_sensor;
    virtual snslink_tb_if vif;

    bit idle_level;  // MISO while CS is high
    frame_plan plans[$];  // plans of the coming frames, first first
    frame_plan started[$];  // frames started and not yet judged
    frame_plan current;
    longint unsigned frames_started;
    longint unsigned frames_ended;
    longint unsigned plan_underruns;
    longint unsigned cycle;
    bit frame_open;
    // Frames whose CS rose, for the bench's timing checks.
    frame_plan closed[$];

    protected bit sck_prev;
    protected bit cs_n_prev;
    protected bit intended;
    protected bit delay_line[$];
    protected int unsigned launched;

    function new(virtual snslink_tb_if vif_in);
      vif = vif_in;
      idle_level = 1'b1;
      frames_started = 0;
      frames_ended = 0;
      plan_underruns = 0;
      cycle = 0;
      current = null;
      frame_open = 1'b0;
      sck_prev = 1'b0;
      cs_n_prev = 1'b1;
      intended = 1'b1;
      launched = 0;
    endfunction

    protected function bit stream_bit(int unsigned index);
      case (current.answer)
        ANSWER_STUCK_0: return 1'b0;
        ANSWER_STUCK_1: return 1'b1;
        ANSWER_SILENT: return idle_level;
        default: return index < current.stream.size() ? current.stream[index] : idle_level;
      endcase
    endfunction

    protected function void launch();
      intended = stream_bit(launched);
      launched++;
    endfunction

    // Once a cycle, in the middle of the cycle; cycle_now is the bench's
    // number of the cycle.
    function void tick(longint unsigned cycle_now);
      bit sck_now;
      bit cs_n_now;
      bit leading;
      int unsigned delay_now;
      cycle = cycle_now;
      sck_now = vif.sck;
      cs_n_now = vif.cs_n;
      if (cs_n_prev && !cs_n_now) begin
        if (plans.size() == 0) begin
          // The bench ran out of plans: answer nothing, and say so.
          plan_underruns++;
          current = new();
          current.fault = FAULT_SILENT;
          current.answer = ANSWER_SILENT;
          current.cpol = sck_now;
          current.cpha = 1'b0;
          current.delay = 0;
        end else begin
          current = plans.pop_front();
        end
        started.push_back(current);
        frame_open = 1'b1;
        launched   = 0;
        frames_started++;
        current.cs_fall_cycle = cycle;
        current.closed = 1'b0;
        // With CPHA 0 the first bit goes out when CS falls, before the
        // first (sampling) edge.
        if (!current.cpha) launch();
        else if (current.answer != ANSWER_NORMAL) intended = stream_bit(0);
      end else if (!cs_n_prev && cs_n_now && frame_open) begin
        frame_open = 1'b0;
        frames_ended++;
        current.cs_rise_cycle = cycle;
        current.closed = 1'b1;
        closed.push_back(current);
        intended = idle_level;
      end
      if (frame_open && !cs_n_now && sck_now != sck_prev) begin
        leading = sck_prev == current.cpol;
        current.edge_cycles.push_back(cycle);
        current.edge_leading.push_back(leading);
        current.edge_level.push_back(sck_now);
        // Sampling edge: leading with CPHA 0, trailing with CPHA 1; the
        // other edge launches the next bit.
        if (leading != current.cpha) current.mosi_bits.push_back(vif.mosi);
        else launch();
      end
      sck_prev  = sck_now;
      cs_n_prev = cs_n_now;
      delay_now = (current == null) ? 0 : current.delay;
      delay_line.push_back(intended);
      while (delay_line.size() > delay_now + 1) void'(delay_line.pop_front());
      if (delay_line.size() == delay_now + 1) vif.miso = delay_line[0];
      else vif.miso = idle_level;
    endfunction

    // After a reset of the block: the open frame is aborted.
    function void abort_all();
      started.delete();
      closed.delete();
      plans.delete();
      frame_open = 1'b0;
    endfunction
  endclass

endpackage
