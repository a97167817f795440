// =============================================================================
// tb_dsc_pm.sv : power manager and register unit test
// =============================================================================

module tb_dsc_pm;
  import dsc_pkg::*;

  // ===========================================================================
  // Clock, resets and the unit
  // ===========================================================================

  localparam longint Watchdog = 100000;

  logic clk;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    treq_valid;
  logic [  NumThreads-1:0] dec_enable;

  dsc_flush_if flush_bus ();
  dsc_commit_if commit_bus ();
  dsc_capture_if capture_bus ();
  dsc_fill_if fill_bus ();
  dsc_event_if event_bus ();
  dsc_ctrl_if ctrl_bus ();

  dsc_pm u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .treq_valid(treq_valid),
      .flush     (flush_bus.unit),
      .retire    (commit_bus.listen),
      .capture   (capture_bus.mon),
      .fill      (fill_bus.mon),
      .events    (event_bus.pm),
      .ctrl      (ctrl_bus.pm),
      .dec_enable(dec_enable)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    logic [2:0] renamed;
    logic [2:0] trace_renamed;
    logic [3:0] map_reads;
    logic       lookup;
    logic       hit;
    logic [8:0] comparators;
    logic [1:0] replays;
    logic       repair;
    logic       walk;
    logic       walk_busy;
    logic [2:0] commits;
    logic       decode;
    logic       running;
  } event_t;

  // Register file as software sees it
  logic                   trace_en;
  logic            [ 1:0] thread_en;
  logic                   policy_rr;
  logic                   freeze;
  logic            [ 5:0] rob_cap      [NumThreads];
  logic            [ 6:0] sched_cap    [NumThreads];
  logic            [15:0] replay_thr;
  logic            [15:0] replay_win;
  logic            [ 7:0] decode_hyst;

  longint unsigned        counters     [NumThreads] [NumCounters];
  event_t                 events_q     [NumThreads];
  logic            [ 3:0] gated_q;
  logic            [ 3:0] ways_q;
  longint                 engine_reads;
  localparam int EngineCounters[2] = '{CntBankGated, CntTcEnables};
  bit            repair_open[NumThreads];
  bit            decode     [NumThreads];
  int            hits       [NumThreads];
  logic   [31:0] latch_high;
  bit            treq_q;
  int            trace_off_wakes;

  longint        cyc = 0;
  int            errors = 0;
  string         test_name;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("[%0d] %s: %s", cyc, test_name, what);
  endtask

  function automatic void reset_registers();
    trace_en  = 1'b1;
    thread_en = 2'b11;
    policy_rr = 1'b0;
    freeze    = 1'b0;
    foreach (rob_cap[t]) rob_cap[t] = 6'd28;
    foreach (sched_cap[t]) sched_cap[t] = 7'd48;
    replay_thr  = 16'd16;
    replay_win  = 16'd1024;
    decode_hyst = 8'd4;
    foreach (counters[t, k]) counters[t][k] = 0;
    latch_high = '0;
  endfunction

  function automatic void reset_engine();
    for (int t = 0; t < NumThreads; t++) begin
      events_q[t] = '{default: '0};
      repair_open[t] = 1'b0;
      decode[t] = 1'b1;
      hits[t] = 0;
    end
    treq_q  = 1'b0;
    gated_q = '0;
    ways_q  = '0;
  endfunction

  // Address decode, written from the register map
  function automatic bit mapped(logic [11:0] a);
    if (a[1:0] != 0) return 0;
    if (a inside {12'h000, 12'h004, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02c,
                  12'h030, 12'h034, 12'h038})
      return 1;
    if ((a >= 12'h100 && a < 12'h100 + 8 * NumCounters) || (a >= 12'h200 && a < 12'h200 + 8 * NumCounters))
      return 1;
    return 0;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] a);
    case (a)
      12'h000: return 32'h4453_4331;
      12'h004: return 32'd1;
      12'h010: return {27'd0, policy_rr, 1'b0, thread_en[1], thread_en[0], trace_en};
      12'h014: return {30'd0, freeze, 1'b0};
      12'h020: return 32'(rob_cap[0]);
      12'h024: return 32'(rob_cap[1]);
      12'h028: return 32'(sched_cap[0]);
      12'h02c: return 32'(sched_cap[1]);
      12'h030: return 32'(replay_thr);
      12'h034: return 32'(replay_win);
      12'h038: return 32'(decode_hyst);
      default: begin
        int t = (a[11:8] == 4'h2) ? 1 : 0;
        int k = int'(a[7:3]);
        if (!a[2]) return counters[t][k][31:0];
        return latch_high;
      end
    endcase
  endfunction

  function automatic void model_write(logic [11:0] a, logic [31:0] d);
    case (a)
      12'h010: begin
        trace_en  = d[0];
        thread_en = d[2:1];
        policy_rr = d[4];
      end
      12'h014: begin
        freeze = d[1];
        if (d[0]) foreach (counters[t, k]) counters[t][k] = 0;
      end
      12'h020: rob_cap[0] = d[5:0];
      12'h024: rob_cap[1] = d[5:0];
      12'h028: sched_cap[0] = d[6:0];
      12'h02c: sched_cap[1] = d[6:0];
      12'h030: replay_thr = d[15:0];
      12'h034: replay_win = d[15:0];
      12'h038: decode_hyst = d[7:0];
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // APB transactions
  // ===========================================================================

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_t;

  apb_t          apb_q              [         $];
  logic   [31:0] read_log           [         $];
  int            apb_phase;
  apb_t          apb_now;
  logic   [31:0] apb_expect;
  bit            apb_error;

  // Engine activity
  int            knob_events;
  int            knob_lookup;
  int            knob_hit;
  int            reset_cycles;
  int            preset_cycles;
  int            fill_activity;
  bit            first_after_preset;
  bit            seen_first_access;

  event_t        drive              [NumThreads];

  always @(posedge clk) cyc <= cyc + 1;

  always @(negedge clk) begin
    bit clear;
    bit write_now;
    bit trace_en_now;
    logic [1:0] thread_en_now;
    logic [11:0] write_addr;
    logic [31:0] write_data;

    if (cyc > Watchdog) begin
      errors++;
      $display("FAIL tb_dsc_pm: watchdog after %0d cycles in %s", cyc, test_name);
      $finish;
    end

    // Outputs of the last clock edge
    for (int t = 0; t < NumThreads; t++) begin
      if (dec_enable[t] !== (decode[t] || !trace_en)) fail($sformatf("decode enable %0d", t));
      if (ctrl_bus.decode_en[t] !== dec_enable[t]) fail("ctrl decode enable");
      if (ctrl_bus.rob_cap[t] !== rob_cap[t]) fail("rob cap output");
      if (ctrl_bus.sched_cap[t] !== sched_cap[t]) fail("sched cap output");
    end
    if (ctrl_bus.trace_en !== trace_en || ctrl_bus.thread_en !== thread_en
        || ctrl_bus.policy_rr !== policy_rr)
      fail("control outputs");
    if (ctrl_bus.replay_threshold !== replay_thr || ctrl_bus.replay_window !== replay_win
        || ctrl_bus.decode_hysteresis !== decode_hyst)
      fail("replay or hysteresis outputs");

    thread_en_now = thread_en;
    trace_en_now  = trace_en;

    // Resets for this cycle
    rst_n = (reset_cycles == 0);
    if (reset_cycles > 0) reset_cycles--;
    first_after_preset = (preset_cycles == 0) && !presetn && cyc > 10;
    presetn = (preset_cycles == 0);
    if (preset_cycles > 0) preset_cycles--;

    // APB: a setup phase, then an access phase that waits while presetn is low
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    write_now = 1'b0;
    if (apb_phase == 1) begin
      psel = 1'b1;
      penable = 1'b1;
      pwrite = apb_now.write;
      paddr = apb_now.addr;
      pwdata = apb_now.data;
      if (presetn) begin
        // The access phase shows the registers of this cycle
        apb_phase = 2;
        if (first_after_preset) seen_first_access = 1'b1;
        apb_error  = !mapped(apb_now.addr);
        apb_expect = (apb_now.write || apb_error) ? '0 : model_read(apb_now.addr);
        if (apb_now.write && !apb_error) begin
          write_now  = 1'b1;
          write_addr = apb_now.addr;
          write_data = apb_now.data;
        end
        if (!apb_now.write && !apb_error && apb_now.addr[11:8] != 0 && !apb_now.addr[2]) begin
          latch_high = counters[(apb_now.addr[11:8]==4'h2)?1 : 0][int'(apb_now.addr[7:3])][63:32];
        end
      end
    end else if (apb_q.size() != 0) begin
      apb_now = apb_q.pop_front();
      psel = 1'b1;
      pwrite = apb_now.write;
      paddr = apb_now.addr;
      pwdata = apb_now.data;
      apb_phase = 1;
    end

    // Counters count the events registered one cycle earlier
    clear = write_now && write_addr == 12'h014 && write_data[0];
    if (presetn && write_now && write_addr == 12'h010 && !write_data[0] && trace_en_now
        && !decode[0] && !decode[1])
      trace_off_wakes++;
    if (!presetn) begin
      reset_registers();
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        bit pending;
        pending = events_q[t].repair || (repair_open[t] && events_q[t].renamed == 0);
        if (!freeze) begin
          counters[t][CntCycles] += events_q[t].running;
          counters[t][CntRenamed] += events_q[t].renamed;
          counters[t][CntTraceRenamed] += events_q[t].trace_renamed;
          counters[t][CntLookups] += events_q[t].lookup;
          counters[t][CntHits] += events_q[t].hit;
          counters[t][CntMapReads] += events_q[t].map_reads;
          counters[t][CntComparators] += events_q[t].comparators;
          counters[t][CntReplays] += events_q[t].replays;
          counters[t][CntRepairs] += events_q[t].repair;
          // A repair event comes in repair cycle 1 and counts from the resolution
          counters[t][CntRepairCycles] += events_q[t].repair ? 2 : pending;
          counters[t][CntWalks] += events_q[t].walk;
          counters[t][CntWalkCycles] += events_q[t].walk_busy;
          counters[t][CntDecodeActive] += events_q[t].decode;
          counters[t][CntCommits] += events_q[t].commits;
        end
      end
      if (!freeze) begin
        counters[0][CntBankGated] += $countones(gated_q);
        counters[0][CntTcEnables] += $countones(ways_q);
      end
      if (write_now) model_write(write_addr, write_data);
      if (clear) foreach (counters[t, k]) counters[t][k] = 0;
    end
    for (int t = 0; t < NumThreads; t++) begin
      repair_open[t] = rst_n && (events_q[t].repair || (repair_open[t] && events_q[t].renamed == 0));
    end

    // New events for this cycle
    for (int t = 0; t < NumThreads; t++) begin
      drive[t] = '{default: '0};
      if (rst_n && $urandom_range(99) < knob_events) begin
        drive[t].renamed = 3'($urandom_range(6));
        drive[t].trace_renamed = 3'($urandom_range(int'(drive[t].renamed)));
        drive[t].map_reads = 4'($urandom_range(12));
        drive[t].comparators = 9'($urandom);
        drive[t].replays = 2'($urandom);
        drive[t].repair = $urandom_range(19) == 0;
        drive[t].walk = $urandom_range(29) == 0;
        drive[t].walk_busy = $urandom_range(3) == 0;
        drive[t].commits = 3'($urandom_range(6));
      end
      if (rst_n && $urandom_range(99) < knob_lookup) begin
        drive[t].lookup = 1'b1;
        drive[t].hit = $urandom_range(99) < knob_hit;
      end
      event_bus.renamed[t] = drive[t].renamed;
      event_bus.trace_renamed[t] = drive[t].trace_renamed;
      event_bus.map_reads[t] = drive[t].map_reads;
      event_bus.lookup[t] = drive[t].lookup;
      event_bus.hit[t] = drive[t].hit;
      event_bus.comparators[t] = drive[t].comparators;
      event_bus.replays[t] = drive[t].replays;
      event_bus.repair[t] = drive[t].repair;
      event_bus.walk[t] = drive[t].walk;
      event_bus.walk_busy[t] = drive[t].walk_busy;
      event_bus.commits[t] = drive[t].commits;
    end

    // Engine-wide events: gated scheduler banks and enabled trace-cache ways
    begin
      logic [3:0] gated_now;
      logic [3:0] ways_now;
      gated_now = '0;
      ways_now  = '0;
      if (rst_n && $urandom_range(99) < knob_events) begin
        gated_now = 4'($urandom);
        ways_now  = 4'($urandom);
      end
      event_bus.bank_gated = gated_now;
      event_bus.way_enable = ways_now;
      gated_q = rst_n ? gated_now : '0;
      ways_q = rst_n ? ways_now : '0;
    end

    // Decode enable from this cycle's lookups
    for (int t = 0; t < NumThreads; t++) begin
      drive[t].decode  = decode[t] || !trace_en_now;
      drive[t].running = thread_en_now[t];
      if (!rst_n) begin
        decode[t] = 1'b1;
        hits[t]   = 0;
      end else if (!trace_en_now || (drive[t].lookup && !drive[t].hit)) begin
        decode[t] = 1'b1;
        hits[t]   = 0;
      end else if (drive[t].lookup) begin
        if (hits[t] < 255) hits[t]++;
        if (ctrl_bus.decode_hysteresis != 0 && hits[t] >= int'(ctrl_bus.decode_hysteresis))
          decode[t] = 1'b0;
      end
      events_q[t] = rst_n ? drive[t] : '{default: '0};
    end

    // Activity for the clock enables
    treq_valid = $urandom_range(99) < 20;
    fill_bus.valid = fill_activity != 0 && $urandom_range(9) == 0;
    fill_bus.busy = fill_activity != 0 && $urandom_range(4) == 0;
    capture_bus.valid = $urandom_range(9) == 0;
    commit_bus.valid = ($urandom_range(9) == 0) ? 6'b000001 : '0;
    flush_bus.valid = ($urandom_range(29) == 0) ? 2'b01 : '0;
    flush_bus.invalidate = $urandom_range(49) == 0;

    // Combinational outputs settle after the drive
    #1;
    if (pready !== presetn) fail("pready");
    if (!presetn && prdata !== '0) fail("prdata in reset");
    if (apb_phase == 1 && penable) begin
      if (pready !== 1'b0 || prdata !== '0 || pslverr !== 1'b0) fail("access completed in reset");
    end else if (apb_phase == 2) begin
      if (pslverr !== apb_error) fail($sformatf("pslverr at %h", apb_now.addr));
      if (!apb_now.write && prdata !== apb_expect) begin
        fail($sformatf("read %h gave %h, expected %h", apb_now.addr, prdata, apb_expect));
      end
      if (!apb_now.write) read_log.push_back(prdata);
      apb_phase = 0;
    end else if (pslverr !== 1'b0) begin
      fail("pslverr outside an access");
    end
    if (ctrl_bus.tc_clock_en !== (!rst_n || treq_valid || treq_q || fill_bus.valid
                                  || flush_bus.invalidate))
      fail("trace-cache clock enable");
    if (ctrl_bus.fill_clock_en !== (!rst_n || capture_bus.valid || commit_bus.valid != 0
                                    || flush_bus.valid != 0 || flush_bus.invalidate
                                    || fill_bus.busy || fill_bus.valid))
      fail("fill clock enable");
    treq_q = rst_n && treq_valid;
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apb_idle();
    while (apb_q.size() != 0 || apb_phase != 0) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic write(logic [11:0] a, logic [31:0] d);
    apb_q.push_back('{write: 1'b1, addr: a, data: d});
  endtask

  task automatic read(logic [11:0] a);
    apb_q.push_back('{write: 1'b0, addr: a, data: '0});
  endtask

  localparam logic [11:0] Registers[11] = '{
      12'h000,
      12'h004,
      12'h010,
      12'h014,
      12'h020,
      12'h024,
      12'h028,
      12'h02c,
      12'h030,
      12'h034,
      12'h038
  };

  task automatic read_all();
    foreach (Registers[i]) read(Registers[i]);
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < NumCounters; k++) begin
        read(12'(12'h100 * (t + 1) + 8 * k));
        read(12'(12'h100 * (t + 1) + 8 * k + 4));
      end
    end
  endtask

  task automatic test_reset_values();
    test_name   = "reset values";
    knob_events = 0;
    knob_lookup = 0;
    read_all();
    apb_idle();
  endtask

  task automatic test_access();
    test_name = "register access";
    for (int n = 0; n < 200; n++) begin
      logic [11:0] a = Registers[$urandom_range(10)];
      if (a == 12'h014) write(a, {$urandom} & 32'hffff_fffe);
      else write(a, $urandom);
      read(a);
    end
    // Caps written below any occupancy are taken as they are
    write(12'h020, 32'd1);
    write(12'h024, 32'd0);
    write(12'h028, 32'd2);
    read(12'h020);
    read(12'h024);
    read(12'h028);
    apb_idle();
    // Addresses outside the map
    for (int n = 0; n < 200; n++) begin
      logic [11:0] a = 12'($urandom);
      if ($urandom_range(1)) write(a, $urandom);
      else read(a);
    end
    read(12'h101);
    read(12'h170);
    read(12'h300);
    write(12'h03c, '1);
    apb_idle();
    // Restore the defaults the later tests start from
    write(12'h010, 32'h17);
    write(12'h014, 32'h0);
    write(12'h038, 32'h4);
    apb_idle();
  endtask

  task automatic test_counters();
    test_name = "counters";
    knob_events = 70;
    knob_lookup = 50;
    knob_hit = 70;
    write(12'h014, 32'h1);
    for (int n = 0; n < 300; n++) begin
      int t = $urandom_range(1);
      int k = $urandom_range(NumCounters - 1);
      read(12'(12'h100 * (t + 1) + 8 * k));
      if ($urandom_range(3) != 0) read(12'(12'h100 * (t + 1) + 8 * k + 4));
      if ($urandom_range(20) == 0) write(12'h014, 32'($urandom_range(3)));
    end
    apb_idle();
    write(12'h014, 32'h0);
    apb_idle();
  endtask

  // Gated banks and trace-cache way enables count in thread 0's block alone
  task automatic test_engine_counters();
    test_name = "engine counters";
    knob_events = 80;
    engine_reads = 0;
    write(12'h014, 32'h1);
    wait_cycles(50);
    for (int n = 0; n < 20; n++) begin
      foreach (EngineCounters[i]) begin
        for (int t = 0; t < NumThreads; t++) begin
          read(12'(12'h100 * (t + 1) + 8 * EngineCounters[i]));
          read(12'(12'h100 * (t + 1) + 8 * EngineCounters[i] + 4));
        end
        if (counters[0][EngineCounters[i]] != 0) engine_reads++;
      end
      wait_cycles($urandom_range(10));
    end
    apb_idle();
    if (engine_reads == 0) fail("engine counters never counted");
  endtask

  // The high word only moves after 2**32 events, so the counter is preset
  task automatic test_latch();
    test_name   = "high word latch";
    knob_events = 100;
    apb_idle();
    write(12'h014, 32'h2);
    apb_idle();
    // The frozen-counter assertion does not expect a value put in from outside
    $assertoff;
    @(negedge clk);
    u_dut.count_q[0][CntComparators] = 64'h0000_0004_ffff_f000;
    counters[0][CntComparators] = 64'h0000_0004_ffff_f000;
    wait_cycles(2);
    $asserton;
    write(12'h014, 32'h0);
    for (int n = 0; n < 40; n++) begin
      read(12'(12'h100 + 8 * CntComparators));
      wait_cycles($urandom_range(20));
      read(12'(12'h100 + 8 * CntComparators + 4));
      read(12'(12'h100 + 8 * CntComparators + 4));
      read(12'(12'h200 + 8 * CntComparators + 4));
    end
    apb_idle();
    if (counters[0][CntComparators][63:32] < 5) fail("high word never moved");
  endtask

  task automatic test_decode();
    test_name   = "decode enable";
    knob_events = 0;
    knob_lookup = 60;
    for (int h = 0; h < 4; h++) begin
      knob_hit = (h % 2) ? 95 : 60;
      write(12'h038, 32'(h * 3));
      wait_cycles(300);
      apb_idle();
    end
    // Trace path off holds the decoder on
    write(12'h010, 32'h16);
    knob_hit = 100;
    wait_cycles(100);
    write(12'h010, 32'h17);
    write(12'h038, 32'h4);
    wait_cycles(100);
    apb_idle();
  endtask

  // The trace path is turned off while both decode enables are low, and both
  // must be high from the cycle after the write
  task automatic test_trace_off_wake();
    test_name   = "trace path off";
    knob_events = 0;
    knob_lookup = 100;
    knob_hit    = 100;
    write(12'h038, 32'h4);
    write(12'h010, 32'h7);
    apb_idle();
    for (int n = 0; n < 50 && (decode[0] || decode[1]); n++) @(posedge clk);
    write(12'h010, 32'h6);
    apb_idle();
    wait_cycles(10);
    write(12'h010, 32'h17);
    apb_idle();
    if (trace_off_wakes == 0) fail("trace path never turned off with both decode enables low");
  endtask

  task automatic test_preset();
    test_name = "presetn alone";
    knob_events = 70;
    knob_lookup = 50;
    fill_activity = 1;
    write(12'h020, 32'd9);
    write(12'h034, 32'd77);
    write(12'h010, 32'h13);
    for (int n = 0; n < 20; n++) read(12'h100 + 12'($urandom_range(NumCounters - 1) * 8));
    wait_cycles(15);
    preset_cycles = 3;
    wait_cycles(3);
    // Transfers caught by presetn complete after it, against the reset values
    read(12'h020);
    read(12'h034);
    read(12'h010);
    read(12'h108);
    apb_idle();
    read_all();
    apb_idle();
  endtask

  task automatic test_rst_alone();
    test_name   = "rst_n alone";
    knob_events = 70;
    knob_lookup = 50;
    write(12'h024, 32'd17);
    write(12'h02c, 32'd33);
    write(12'h030, 32'd5);
    write(12'h010, 32'h05);
    apb_idle();
    for (int n = 0; n < 10; n++) read(12'h200 + 12'($urandom_range(NumCounters - 1) * 8));
    reset_cycles = 4;
    wait_cycles(1);
    read_all();
    apb_idle();
    write(12'h010, 32'h17);
    apb_idle();
  endtask

  initial begin
    apb_phase = 0;
    trace_off_wakes = 0;
    knob_events = 0;
    knob_lookup = 0;
    knob_hit = 0;
    fill_activity = 0;
    reset_cycles = 3;
    preset_cycles = 3;
    psel = 1'b0;
    penable = 1'b0;
    treq_valid = 1'b0;
    test_name = "reset";
    reset_registers();
    reset_engine();
    commit_bus.valid = '0;
    flush_bus.valid = '0;
    flush_bus.invalidate = 1'b0;
    capture_bus.valid = 1'b0;
    fill_bus.valid = 1'b0;
    fill_bus.busy = 1'b0;
    wait_cycles(2);

    test_reset_values();
    test_access();
    test_counters();
    test_engine_counters();
    test_latch();
    test_decode();
    test_trace_off_wake();
    test_preset();
    test_rst_alone();
    test_name = "random";
    knob_events = 60;
    knob_lookup = 40;
    knob_hit = 80;
    for (int n = 0; n < 300; n++) begin
      if ($urandom_range(3) == 0) read(Registers[$urandom_range(10)]);
      else read(12'(12'h100 * ($urandom_range(1) + 1) + 4 * $urandom_range(2 * NumCounters - 1)));
    end
    apb_idle();

    if (!seen_first_access) fail("no transfer in the first cycle after presetn");
    if (errors == 0) $display("PASS tb_dsc_pm (%0d cycles)", cyc);
    else $display("FAIL tb_dsc_pm: %0d errors, first in the log above", errors);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
