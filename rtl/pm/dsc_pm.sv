// =============================================================================
// dsc_pm.sv : APB registers, event counters and power enables
// =============================================================================

module dsc_pm
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // APB slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Activity seen by the clock enables
    input logic                treq_valid,
          dsc_flush_if.unit    flush,
          dsc_commit_if.listen retire,
          dsc_capture_if.mon   capture,
          dsc_fill_if.mon      fill,

    dsc_event_if.pm events,
    dsc_ctrl_if.pm  ctrl,

    output logic [NumThreads-1:0] dec_enable
);

  // ===========================================================================
  // Build
  // ===========================================================================

`ifdef DSC_LITE
  localparam bit Lite = 1'b1;
`else
  localparam bit Lite = 1'b0;
`endif

  localparam int CounterWidth = 64;
  localparam int HalfWidth = CounterWidth / 2;
  localparam int CounterIndexWidth = 5;
  localparam int HitCountWidth = 8;

  typedef logic [CounterWidth-1:0] counter_t;

  // ===========================================================================
  // APB access
  // ===========================================================================

  logic                    access;
  logic                    write_access;
  logic                    read_access;
  logic [ApbAddrWidth-1:0] address_q;

  // presetn takes priority in every register that an access writes, so it
  // gates only the three outputs
  assign access       = psel && penable;
  assign write_access = access && pwrite;
  assign read_access  = access && !pwrite;

  // The address is taken while psel is high, also during presetn, so that an
  // access phase held through presetn decodes the address of its setup phase
  always_ff @(posedge clk) begin
    if (psel) begin
      address_q <= paddr;
    end
  end

  // Counter words: thread from bits 11:8, counter from bits 7:3, high word at +4
  logic                            counter_space;
  thread_t                         counter_thread;
  logic    [CounterIndexWidth-1:0] counter_index;
  logic                            counter_high_word;
  logic                            counter_hit;
  logic                            register_hit;
  logic                            address_ok;

  always_comb begin
    counter_space = (address_q[11:8] == RegCountBase0[11:8]) || (address_q[11:8] == RegCountBase1[11:8]);
    counter_thread = thread_t'(address_q[11:8] == RegCountBase1[11:8]);
    counter_index = address_q[7:3];
    counter_high_word = address_q[2];
    counter_hit = counter_space && (counter_index < CounterIndexWidth'(NumCounters));

    register_hit = address_q inside {RegId, RegConfig, RegCtrl, RegCountCtrl, RegRobCap0, RegRobCap1,
                                 RegSchedCap0, RegSchedCap1, RegReplayThr, RegReplayWin,
                                 RegDecodeHyst};

    address_ok = (address_q[1:0] == 2'b00) && (register_hit || counter_hit);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                                   trace_en_q;
  logic [NumThreads-1:0]                  thread_en_q;
  logic                                   policy_rr_q;
  logic                                   freeze_q;
  logic [NumThreads-1:0][RobRowWidth-1:0] rob_cap_q;
  logic [NumThreads-1:0][            6:0] sched_cap_q;
  logic [          15:0]                  replay_threshold_q;
  logic [          15:0]                  replay_window_q;
  logic [           7:0]                  decode_hysteresis_q;
  logic                                   clear_counters;

  assign clear_counters = write_access && address_ok && (address_q == RegCountCtrl) && pwdata[0];

  always_ff @(posedge clk) begin
    if (!presetn) begin
      trace_en_q          <= !Lite;
      thread_en_q         <= '1;
      policy_rr_q         <= 1'b0;
      freeze_q            <= 1'b0;
      rob_cap_q           <= {NumThreads{RobRowWidth'(RobCapReset)}};
      sched_cap_q         <= {NumThreads{7'(SchedCapReset)}};
      replay_threshold_q  <= 16'(ReplayThrReset);
      replay_window_q     <= 16'(ReplayWinReset);
      decode_hysteresis_q <= 8'(DecodeHystReset);
    end else if (write_access && address_ok) begin
      case (address_q)
        RegCtrl: begin
          trace_en_q     <= pwdata[CtrlTraceEn] && !Lite;
          thread_en_q[0] <= pwdata[CtrlThreadEn0];
          thread_en_q[1] <= pwdata[CtrlThreadEn1];
          policy_rr_q    <= pwdata[CtrlPolicyRr];
        end
        RegCountCtrl:  freeze_q <= pwdata[1];
        RegRobCap0:    rob_cap_q[0] <= pwdata[RobRowWidth-1:0];
        RegRobCap1:    rob_cap_q[1] <= pwdata[RobRowWidth-1:0];
        RegSchedCap0:  sched_cap_q[0] <= pwdata[6:0];
        RegSchedCap1:  sched_cap_q[1] <= pwdata[6:0];
        RegReplayThr:  replay_threshold_q <= pwdata[15:0];
        RegReplayWin:  replay_window_q <= pwdata[15:0];
        RegDecodeHyst: decode_hysteresis_q <= pwdata[7:0];
        default: ;
      endcase
    end
  end

  assign ctrl.trace_en          = trace_en_q;
  assign ctrl.thread_en         = thread_en_q;
  assign ctrl.policy_rr         = policy_rr_q;
  assign ctrl.rob_cap           = rob_cap_q;
  assign ctrl.sched_cap         = sched_cap_q;
  assign ctrl.replay_threshold  = replay_threshold_q;
  assign ctrl.replay_window     = replay_window_q;
  assign ctrl.decode_hysteresis = decode_hysteresis_q;

  // ===========================================================================
  // Events, registered before they are counted
  // ===========================================================================

  logic [NumThreads-1:0][2:0] renamed_q;
  logic [NumThreads-1:0][2:0] trace_renamed_q;
  logic [NumThreads-1:0][3:0] map_reads_q;
  logic [NumThreads-1:0]      lookup_q;
  logic [NumThreads-1:0]      hit_q;
  logic [NumThreads-1:0][8:0] comparators_q;
  logic [NumThreads-1:0][1:0] replays_q;
  logic [NumThreads-1:0]      repair_q;
  logic [NumThreads-1:0]      walk_q;
  logic [NumThreads-1:0]      walk_busy_q;
  logic [NumThreads-1:0][2:0] commits_q;
  logic [NumThreads-1:0]      decode_active_q;
  logic [NumThreads-1:0]      running_q;
  logic [NumThreads-1:0]      repair_open_q;
  logic [  NumBanks-1:0]      bank_gated_q;
  logic [    TcWays-1:0]      way_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      renamed_q       <= '0;
      trace_renamed_q <= '0;
      map_reads_q     <= '0;
      lookup_q        <= '0;
      hit_q           <= '0;
      comparators_q   <= '0;
      replays_q       <= '0;
      repair_q        <= '0;
      walk_q          <= '0;
      walk_busy_q     <= '0;
      commits_q       <= '0;
      decode_active_q <= '0;
      running_q       <= '0;
      bank_gated_q    <= '0;
      way_enable_q    <= '0;
    end else begin
      renamed_q       <= events.renamed;
      trace_renamed_q <= events.trace_renamed;
      map_reads_q     <= events.map_reads;
      lookup_q        <= events.lookup;
      hit_q           <= events.hit;
      comparators_q   <= events.comparators;
      replays_q       <= events.replays;
      repair_q        <= events.repair;
      walk_q          <= events.walk;
      walk_busy_q     <= events.walk_busy;
      commits_q       <= events.commits;
      decode_active_q <= dec_enable;
      running_q       <= thread_en_q;
      bank_gated_q    <= events.bank_gated;
      way_enable_q    <= Lite ? '0 : events.way_enable;
    end
  end

  // A repair stays open from its event until the thread's next bundle is
  // renamed; a bundle in the event cycle itself is older and does not close it.
  // The event is seen here two cycles after the resolution, so it counts 2 for
  // the resolution cycle and repair cycle 1.
  logic [NumThreads-1:0] repair_pending;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      repair_pending[t] = repair_q[t] || (repair_open_q[t] && renamed_q[t] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_open_q <= '0;
    end else begin
      repair_open_q <= repair_pending;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  counter_t [NumThreads-1:0][NumCounters-1:0]      count_value;
  logic     [NumThreads-1:0][NumCounters-1:0][9:0] increment;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      increment[t]                  = '0;
      increment[t][CntCycles]       = 10'(running_q[t]);
      increment[t][CntRenamed]      = 10'(renamed_q[t]);
      increment[t][CntTraceRenamed] = 10'(trace_renamed_q[t]);
      increment[t][CntLookups]      = 10'(lookup_q[t]);
      increment[t][CntHits]         = 10'(hit_q[t]);
      increment[t][CntMapReads]     = 10'(map_reads_q[t]);
      increment[t][CntComparators]  = 10'(comparators_q[t]);
      increment[t][CntReplays]      = 10'(replays_q[t]);
      increment[t][CntRepairs]      = 10'(repair_q[t]);
      increment[t][CntRepairCycles] = repair_q[t] ? 10'd2 : 10'(repair_pending[t]);
      increment[t][CntWalks]        = 10'(walk_q[t]);
      increment[t][CntWalkCycles]   = 10'(walk_busy_q[t]);
      increment[t][CntDecodeActive] = 10'(decode_active_q[t]);
      increment[t][CntCommits]      = 10'(commits_q[t]);
    end

    // Engine-wide counts go to thread 0's block, and thread 1's copies stay zero
    increment[0][CntBankGated] = 10'($countones(bank_gated_q));
    increment[0][CntTcEnables] = 10'($countones(way_enable_q));
  end

  // Each counter adds into its low word and carries into the high word one
  // cycle later, to avoid a 64-bit carry chain. A carry still pending is part
  // of the value, so every read adds it to the high word.
  counter_t [NumThreads-1:0][NumCounters-1:0] count_q;
  logic     [NumThreads-1:0][NumCounters-1:0] carry_q;

  always_ff @(posedge clk) begin
    if (!presetn || clear_counters) begin
      count_q <= '0;
      carry_q <= '0;
    end else if (!freeze_q) begin
      for (int t = 0; t < NumThreads; t++) begin
        for (int k = 0; k < NumCounters; k++) begin
          {carry_q[t][k], count_q[t][k][HalfWidth-1:0]} <=
              {1'b0, count_q[t][k][HalfWidth-1:0]} + (HalfWidth + 1)'(increment[t][k]);
          count_q[t][k][CounterWidth-1:HalfWidth] <=
              count_q[t][k][CounterWidth-1:HalfWidth] + HalfWidth'(carry_q[t][k]);
        end
      end
    end
  end

  // Counter values as software reads them
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < NumCounters; k++) begin
        count_value[t][k] = count_q[t][k] + {HalfWidth'(carry_q[t][k]), HalfWidth'(0)};
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // Counter hits lie below NumCounters, so the low bits of the index suffice
  logic [$clog2(NumCounters)-1:0] counter_select;

  assign counter_select = counter_index[$clog2(NumCounters)-1:0];

  // A low-word read latches the high word of the same value; every high-word
  // read returns that one shared latch
  logic [         31:0] latch_high_q;
  logic [HalfWidth-1:0] counter_low;
  logic [HalfWidth-1:0] counter_high;
  logic [         31:0] read_value;

  // High word and carry are selected before the one add of the read
  always_comb begin
    counter_low  = '0;
    counter_high = '0;
    if (counter_hit) begin
      counter_low = count_q[counter_thread][counter_select][HalfWidth-1:0];
      counter_high = count_q[counter_thread][counter_select][CounterWidth-1:HalfWidth]
          + HalfWidth'(carry_q[counter_thread][counter_select]);
    end

    read_value = '0;
    unique case (1'b1)
      address_q == RegId: read_value = IdValue;
      address_q == RegConfig: read_value = {31'd0, !Lite};
      address_q == RegCtrl: begin
        read_value[CtrlTraceEn]   = trace_en_q;
        read_value[CtrlThreadEn0] = thread_en_q[0];
        read_value[CtrlThreadEn1] = thread_en_q[1];
        read_value[CtrlPolicyRr]  = policy_rr_q;
      end
      address_q == RegCountCtrl: read_value = {30'd0, freeze_q, 1'b0};
      address_q == RegRobCap0: read_value = 32'(rob_cap_q[0]);
      address_q == RegRobCap1: read_value = 32'(rob_cap_q[1]);
      address_q == RegSchedCap0: read_value = 32'(sched_cap_q[0]);
      address_q == RegSchedCap1: read_value = 32'(sched_cap_q[1]);
      address_q == RegReplayThr: read_value = 32'(replay_threshold_q);
      address_q == RegReplayWin: read_value = 32'(replay_window_q);
      address_q == RegDecodeHyst: read_value = 32'(decode_hysteresis_q);
      counter_hit && !counter_high_word: read_value = counter_low;
      counter_hit && counter_high_word: read_value = latch_high_q;
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      latch_high_q <= '0;
    end else if (read_access && address_ok && counter_hit && !counter_high_word) begin
      latch_high_q <= counter_high;
    end
  end

  // No transfer while the registers are in reset
  assign pready  = presetn;
  assign prdata  = (presetn && read_access && address_ok) ? read_value : '0;
  assign pslverr = presetn && access && !address_ok;

  // ===========================================================================
  // Decode enable
  // ===========================================================================

  // Raised by a trace miss or with the trace path off, lowered after the
  // programmed number of consecutive hits of the thread, and never when zero
  logic [NumThreads-1:0]                    decode_q;
  logic [NumThreads-1:0][HitCountWidth-1:0] hits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q <= '1;
      hits_q   <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        logic [HitCountWidth-1:0] next_hits;
        next_hits = (hits_q[t] == '1) ? hits_q[t] : hits_q[t] + 1'b1;
        if (!trace_en_q || (events.lookup[t] && !events.hit[t])) begin
          decode_q[t] <= 1'b1;
          hits_q[t]   <= '0;
        end else if (events.lookup[t]) begin
          hits_q[t] <= next_hits;
          if (decode_hysteresis_q != '0 && next_hits >= decode_hysteresis_q) begin
            decode_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  // The registered trace enable raises the output in the cycle after its write,
  // one edge ahead of decode_q, which it then holds high
  assign dec_enable     = decode_q | {NumThreads{!trace_en_q}};
  assign ctrl.decode_en = dec_enable;

  // ===========================================================================
  // Trace-cache and fill clock enables
  // ===========================================================================

  // The clocks run through reset so that synchronous resets take effect
  logic treq_q;
  logic tc_active;
  logic fill_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      treq_q <= 1'b0;
    end else begin
      treq_q <= treq_valid;
    end
  end

  assign tc_active = treq_valid || treq_q || fill.valid || flush.invalidate;
  assign fill_active = capture.valid || (|retire.valid) || (|flush.valid) || flush.invalidate
      || fill.busy || fill.valid;

  assign ctrl.tc_clock_en = !Lite && (!rst_n || tc_active);
  assign ctrl.fill_clock_en = !Lite && (!rst_n || fill_active);

endmodule
