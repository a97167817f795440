// =============================================================================
// tb_dsc_replay.sv : poison bit, clear and resolution filter testbench
// =============================================================================

module tb_dsc_replay;
  import dsc_pkg::*;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  localparam int RandomCycles = 20000;
  localparam int MaxCycles = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  dsc_poison_if poison_bus ();
  dsc_resolve_if resolve_bus ();
  dsc_flush_if flush_bus ();
  dsc_ctrl_if ctrl_bus ();
  dsc_event_if event_bus ();

  logic          [NumLoadPorts-1:0] ld_resp_valid;
  load_outcome_e [NumLoadPorts-1:0] ld_resp;
  logic          [  NumThreads-1:0] res_valid;
  resolve_t      [  NumThreads-1:0] res;

  dsc_replay u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .poison_if    (poison_bus.replay),
      .resolve_if   (resolve_bus.replay),
      .flush_if     (flush_bus.unit),
      .ctrl_if      (ctrl_bus.unit),
      .event_if     (event_bus.replay),
      .ld_resp_valid(ld_resp_valid),
      .ld_resp      (ld_resp),
      .res_valid    (res_valid),
      .res          (res),
      .poison_clear (),
      .poison_cancel()
  );

  // Demotion logic on its own, fed with replay counts directly
  logic [NumThreads-1:0][1:0] throttle_replays;
  logic [          15:0]      throttle_threshold;
  logic [          15:0]      throttle_window;
  logic [NumThreads-1:0]      throttle_demote;
  logic [NumThreads-1:0]      throttle_demote_next;

  dsc_replay_throttle u_throttle (
      .clk      (clk),
      .rst_n    (rst_n),
      .replays  (throttle_replays),
      .threshold(throttle_threshold),
      .window   (throttle_window),
      .demote   (throttle_demote),
      .demote_next(throttle_demote_next)
  );

  // ===========================================================================
  // Model
  // ===========================================================================

  // Outcome of a load: 0 hit, 1 miss, 2 conflict
  typedef struct {
    longint  due;
    int      port;
    int      bit_id;
    thread_t thread;
    age_t    age;
    poison_t poison;
    int      outcome;
  } load_t;

  load_t   loads          [          $];
  bit      busy           [PoisonWidth];
  thread_t bit_thread     [PoisonWidth];
  poison_t clear_next;
  poison_t cancel_next;
  poison_t miss_next;
  int      cancels;
  int      dropped_loads;
  int      demotions;
  int      miss_rate;
  int      conflict_rate;
  int      shadow_rate;
  int      forced_outcome [$];
  poison_t prev_clear_next;

  // Resolution lane accepted last cycle, and those a flush dropped
  bit       [NumThreads-1:0] held_valid;
  resolve_t [NumThreads-1:0] held_res;
  int                        res_flushed;
  poison_t prev_cancel_next;
  poison_t prev_miss_next;
  logic [NumThreads-1:0] prev_demote_next;
  bit      prev_rst_n;
  poison_t forced_poison  [$];
  longint  cyc;
  int      errors;
  string   first_error;
  int      clears;
  int      squashed_loads;
  int      squashed_at_outcome;

  // Throttle model
  int      window_cycle;
  int      window_count   [ NumThreads];
  bit      demoted        [ NumThreads];
  int      replay_window;
  int      replay_threshold;
  int      window_length;
  int      window_threshold;

  function automatic void fail(string what);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cyc, what);
    errors++;
    if (errors < 10) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  function automatic int offered(int port);
    for (int b = port * 8; b < port * 8 + 8; b++) begin
      if (!busy[b]) return b;
    end
    return -1;
  endfunction

  function automatic bit squashes(thread_t thread, age_t age);
    age_t diff;
    if (!flush_bus.valid[thread]) return 1'b0;
    if (flush_bus.all[thread]) return 1'b1;
    diff = flush_bus.age[thread] - age;
    return !((diff != 0) && !diff[AgeWidth-1]);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  bit      rst_next;
  bit      random_on;
  int      load_rate = 60;
  thread_t next_thread;
  age_t    next_age       [NumThreads];

  // Bits of this thread's loads selected at least three cycles ago, outcome not yet acted
  function automatic poison_t shadow_bits(thread_t thread);
    poison_t p = '0;
    foreach (loads[k]) begin
      if (loads[k].thread == thread && loads[k].due <= cyc + 2 && $urandom_range(0, 1) == 0)
        p[loads[k].bit_id] = 1'b1;
    end
    return p;
  endfunction

  task automatic step();
    poison_t exp_clear;
    poison_t exp_cancel;
    poison_t exp_miss;
    int      sel_bit   [NumLoadPorts];
    int      sel_outcome[NumLoadPorts];
    logic [NumThreads-1:0][1:0] exp_replays;
    @(negedge clk);
    rst_n = rst_next;

    // Flush
    flush_bus.valid = '0;
    flush_bus.all = '0;
    flush_bus.age = '0;
    flush_bus.invalidate = 1'b0;
    flush_bus.arch_map = '0;
    flush_bus.oldest_valid = '0;
    flush_bus.oldest_age = '0;
    if (!rst_n) begin
      flush_bus.valid = '1;
      flush_bus.all   = '1;
    end else if (random_on && $urandom_range(0, 99) < 3) begin
      int t = $urandom_range(0, 1);
      flush_bus.valid[t] = 1'b1;
      flush_bus.all[t]   = $urandom_range(0, 3) == 0;
      flush_bus.age[t]   = next_age[t] - age_t'($urandom_range(0, 12));
    end

    // Outcomes of loads selected five cycles ago, none for a load dropped or squashed earlier
    ld_resp_valid = '0;
    ld_resp = '0;
    foreach (loads[k]) begin
      if (loads[k].due == cyc) begin
        ld_resp_valid[loads[k].port] = 1'b1;
        ld_resp[loads[k].port] = load_outcome_e'(loads[k].outcome);
      end
    end

    // Loads selected this cycle on the bits offered
    #1;
    for (int port = 0; port < NumLoadPorts; port++) begin
      int b = offered(port);
      sel_bit[port] = b;
      if (poison_bus.bit_ready[port] !== (b >= 0)) fail($sformatf("bit ready of LD%0d", port));
      else if (b >= 0 && int'(poison_bus.bit_id[port]) != b)
        fail($sformatf("LD%0d offered bit %0d, model %0d", port, poison_bus.bit_id[port], b));
      poison_bus.load_select[port] = 1'b0;
      poison_bus.load_thread[port] = '0;
      poison_bus.load_age[port] = '0;
      poison_bus.load_poison[port] = '0;
      sel_outcome[port] = 0;
      if (rst_n && random_on && b >= 0 && $urandom_range(0, 99) < load_rate) begin
        thread_t t = thread_t'($urandom_range(0, 1));
        if (!flush_bus.valid[t]) begin
          int pick = $urandom_range(0, 99);
          poison_bus.load_select[port] = 1'b1;
          poison_bus.load_thread[port] = t;
          poison_bus.load_age[port] = next_age[t];
          if ($urandom_range(0, 99) < shadow_rate) poison_bus.load_poison[port] = shadow_bits(t);
          if (pick < miss_rate) sel_outcome[port] = 1;
          else if (pick < miss_rate + conflict_rate) sel_outcome[port] = 2;
          next_age[t]++;
        end
      end
      if (port == 0 && forced_outcome.size() > 0 && rst_n && b >= 0) begin
        poison_bus.load_select[port] = 1'b1;
        poison_bus.load_thread[port] = 1'b0;
        poison_bus.load_age[port] = next_age[0];
        poison_bus.load_poison[port] = forced_poison.pop_front();
        sel_outcome[port] = forced_outcome.pop_front();
        next_age[0]++;
      end
    end

    // Resolutions pass unless their poison meets this cycle's cancel
    for (int t = 0; t < NumThreads; t++) begin
      res_valid[t] = rst_n && $urandom_range(0, 3) == 0;
      res[t] = '0;
      res[t].rob_id = rob_id_t'($urandom);
      res[t].poison = poison_t'($urandom);
      res[t].target = pc_t'($urandom);
      res[t].mispredict = $urandom_range(0, 1);
    end
    ctrl_bus.replay_threshold = 16'(replay_threshold);
    ctrl_bus.replay_window = 16'(replay_window);

    #1;
    exp_clear  = rst_n ? clear_next : '0;
    exp_cancel = rst_n ? cancel_next : '0;
    exp_miss   = rst_n ? miss_next : '0;
    exp_replays = '0;
    for (int b = 0; b < PoisonWidth; b++) begin
      if (exp_cancel[b]) exp_replays[bit_thread[b]] = exp_replays[bit_thread[b]] + 2'd1;
    end
    if (rst_n && prev_rst_n && (poison_bus.clear !== prev_clear_next
        || poison_bus.cancel !== prev_cancel_next || poison_bus.miss !== prev_miss_next
        || poison_bus.demote !== prev_demote_next))
      fail("masks or demotion differ from those announced the cycle before");
    // The masks reach the engine's outputs through the back end's reset gate, and
    // every reader inside resets its own state, so they are not checked in reset
    if (rst_n && poison_bus.clear !== exp_clear)
      fail($sformatf("clear %h, model %h", poison_bus.clear, exp_clear));
    if (rst_n && poison_bus.cancel !== exp_cancel)
      fail($sformatf("cancel %h, model %h", poison_bus.cancel, exp_cancel));
    if (rst_n && poison_bus.miss !== exp_miss)
      fail($sformatf("miss %h, model %h", poison_bus.miss, exp_miss));
    if (event_bus.replays !== exp_replays)
      fail($sformatf("replays %h, model %h", event_bus.replays, exp_replays));
    for (int t = 0; t < NumThreads; t++) begin
      if (rst_n && poison_bus.demote[t] !== demoted[t])
        fail($sformatf("thread %0d demotion %0b, model %0b", t, poison_bus.demote[t], demoted[t]));
    end
    for (int t = 0; t < NumThreads; t++) begin
      bit cancelled = (res[t].poison & poison_bus.cancel) != '0;
      bit flushed = squashes(thread_t'(t), res[t].age);
      bit exp_valid = rst_n && res_valid[t] && !cancelled && !flushed;
      if (resolve_bus.early_valid[t] !== exp_valid
          || (exp_valid && resolve_bus.early_res[t] !== res[t]))
        fail($sformatf("early resolution of thread %0d", t));
      if (resolve_bus.valid[t] !== (rst_n && held_valid[t])
          || (held_valid[t] && resolve_bus.res[t] !== held_res[t]))
        fail($sformatf("registered resolution of thread %0d", t));
      if (rst_n && res_valid[t] && !cancelled && flushed) res_flushed++;
      held_valid[t] = exp_valid;
      held_res[t]   = res[t];
    end
    prev_clear_next  = poison_bus.clear_next;
    prev_cancel_next = '0;
    prev_miss_next   = '0;
    for (int port = 0; port < NumLoadPorts; port++) begin
      if ($countones(poison_bus.outcome_bit[port]) > 1)
        fail($sformatf("LD%0d outcome bit %h not one-hot", port, poison_bus.outcome_bit[port]));
      if (poison_bus.outcome_miss[port] && !poison_bus.outcome_cancel[port])
        fail($sformatf("LD%0d outcome missed without a cancel", port));
      if (poison_bus.outcome_cancel[port]) prev_cancel_next |= poison_bus.outcome_bit[port];
      if (poison_bus.outcome_miss[port]) prev_miss_next |= poison_bus.outcome_bit[port];
    end
    prev_demote_next = poison_bus.demote_next;
    prev_rst_n       = rst_n;
    if (poison_bus.clear != '0) clears++;
    if (poison_bus.cancel != '0) cancels++;

    @(posedge clk);

    // Bits whose outcome acted this cycle are free from the next
    for (int b = 0; b < PoisonWidth; b++) begin
      if (exp_clear[b] || exp_cancel[b] || !rst_n) busy[b] = 1'b0;
    end
    clear_next  = '0;
    cancel_next = '0;
    miss_next   = '0;
    begin
      load_t kept[$];
      foreach (loads[k]) begin
        loads[k].poison &= ~exp_clear;
        if (!rst_n) begin
          busy[loads[k].bit_id] = 1'b0;
        end else if (squashes(loads[k].thread, loads[k].age)) begin
          busy[loads[k].bit_id] = 1'b0;
          squashed_loads++;
          if (loads[k].due == cyc) squashed_at_outcome++;
        end else if ((loads[k].poison & exp_cancel) != '0) begin
          // A load in a cancelled shadow gets no outcome and frees its bit now
          busy[loads[k].bit_id] = 1'b0;
          dropped_loads++;
        end else if (loads[k].due == cyc) begin
          if (loads[k].outcome == 0) clear_next[loads[k].bit_id] = 1'b1;
          else cancel_next[loads[k].bit_id] = 1'b1;
          if (loads[k].outcome == 1) miss_next[loads[k].bit_id] = 1'b1;
        end else begin
          kept.push_back(loads[k]);
        end
      end
      loads = kept;
    end
    for (int port = 0; port < NumLoadPorts; port++) begin
      if (poison_bus.load_select[port]) begin
        int b = sel_bit[port];
        busy[b] = 1'b1;
        bit_thread[b] = poison_bus.load_thread[port];
        loads.push_back('{cyc + LoadOutcomeLat, port, b, poison_bus.load_thread[port],
                        poison_bus.load_age[port], poison_bus.load_poison[port] & ~exp_clear,
                        sel_outcome[port]});
      end
    end

    // Replay window and demotion; register values are taken at the start of each window
    if (!rst_n) begin
      window_cycle = 0;
      window_length = replay_window;
      window_threshold = replay_threshold;
      foreach (window_count[t]) window_count[t] = 0;
      foreach (demoted[t]) demoted[t] = 1'b0;
    end else begin
      for (int t = 0; t < NumThreads; t++) window_count[t] += int'(exp_replays[t]);
      if (window_cycle == window_length - 1 || window_length <= 1) begin
        for (int t = 0; t < NumThreads; t++) begin
          bit over = window_length != 0 && window_count[t] > window_threshold;
          if (over && !demoted[t]) demotions++;
          demoted[t] = over;
          window_count[t] = 0;
        end
        window_cycle = 0;
        window_length = replay_window;
        window_threshold = replay_threshold;
      end else begin
        window_cycle++;
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (flush_bus.valid[t] && !flush_bus.all[t]) next_age[t] = flush_bus.age[t];
    end
    cyc++;
  endtask

  task automatic apply_reset(int cycles);
    rst_next = 1'b0;
    repeat (cycles) step();
    loads.delete();
    foreach (busy[b]) busy[b] = 1'b0;
    clear_next  = '0;
    cancel_next = '0;
    miss_next   = '0;
    rst_next    = 1'b1;
  endtask

  // A load in a missed load's shadow is dropped and frees its bit in the cancel cycle
  task automatic case_dropped_load();
    random_on = 1'b0;
    repeat (10) step();
    // Lowest bits of LD0's pool: the missed load takes bit 0, its dependent bit 1
    forced_outcome.push_back(1);
    forced_poison.push_back('0);
    step();
    repeat (2) step();
    forced_outcome.push_back(0);
    forced_poison.push_back(poison_t'(1));
    step();
    repeat (2) step();
    // Cancel cycle: bit 0 cancelled and missed, the dependent dropped
    #2;
    if (poison_bus.cancel !== poison_t'(1) || poison_bus.miss !== poison_t'(1))
      fail("dropped load: cancel and miss of bit 0 not shown at t+6");
    if (u_dut.busy_q[1] !== 1'b1) fail("dropped load: dependent's bit not held before the cancel");
    step();
    #2;
    if (u_dut.busy_q[0] !== 1'b0 || u_dut.busy_q[1] !== 1'b0)
      fail("dropped load: bits not free in the cycle after the cancel");
    if (poison_bus.bit_id[0] !== poison_id_t'(0)) fail("dropped load: bit 0 not offered again");
    repeat (8) step();
    if (dropped_loads == 0) fail("dropped load: model saw no dropped load");
  endtask

  // ===========================================================================
  // Demotion by window and threshold
  // ===========================================================================

  task automatic throttle_case(int window, int threshold, int rate);
    throttle_window = 16'(window);
    throttle_threshold = 16'(threshold);
    window_cycle = 0;
    foreach (window_count[t]) window_count[t] = 0;
    foreach (demoted[t]) demoted[t] = 1'b0;
    rst_next = 1'b0;
    step();
    rst_next = 1'b1;
    for (int k = 0; k < 6 * window + 20; k++) begin
      @(negedge clk);
      rst_n = rst_next;
      for (int t = 0; t < NumThreads; t++) begin
        throttle_replays[t] = ($urandom_range(0, 99) < rate * (t + 1)) ? 2'($urandom_range(1, 2)) :
            2'd0;
      end
      #1;
      for (int t = 0; t < NumThreads; t++) begin
        if (throttle_demote[t] !== demoted[t])
          fail($sformatf("thread %0d demotion %0b, model %0b", t, throttle_demote[t], demoted[t]));
      end
      @(posedge clk);
      for (int t = 0; t < NumThreads; t++) window_count[t] += int'(throttle_replays[t]);
      if (window_cycle == window - 1 || window <= 1) begin
        for (int t = 0; t < NumThreads; t++) begin
          demoted[t] = window != 0 && window_count[t] > threshold;
          window_count[t] = 0;
        end
        window_cycle = 0;
      end else begin
        window_cycle++;
      end
    end
    throttle_replays = '0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    clears = 0;
    res_flushed = 0;
    held_valid = '0;
    squashed_loads = 0;
    squashed_at_outcome = 0;
    clear_next = '0;
    foreach (busy[b]) busy[b] = 1'b0;
    foreach (next_age[t]) next_age[t] = '0;
    cancel_next = '0;
    miss_next = '0;
    miss_rate = 0;
    conflict_rate = 0;
    shadow_rate = 0;
    replay_window = 1024;
    replay_threshold = 16;
    window_cycle = 0;
    foreach (window_count[t]) window_count[t] = 0;
    foreach (demoted[t]) demoted[t] = 1'b0;
    throttle_replays = '0;
    throttle_threshold = 16'd16;
    throttle_window = 16'd1024;
    poison_bus.load_select = '0;
    random_on = 1'b0;
    apply_reset(3);

    // A load in the first cycle after reset
    random_on = 1'b1;
    load_rate = 100;
    repeat (20) step();

    // Random loads with flushes, back-to-back selects and a reset in mid-traffic
    for (int k = 0; k < RandomCycles; k++) begin
      if (k % 2000 == 0) load_rate = (k % 4000 == 0) ? 100 : 40;
      if (k == RandomCycles / 2) apply_reset(2);
      step();
    end
    random_on = 1'b0;
    repeat (10) step();

    case_dropped_load();

    // Misses, conflicts and shadow loads; demotion by window and threshold on real replays
    random_on = 1'b1;
    miss_rate = 20;
    conflict_rate = 10;
    shadow_rate = 60;
    for (int k = 0; k < RandomCycles; k++) begin
      if (k % 2000 == 0) load_rate = (k % 4000 == 0) ? 100 : 40;
      if (k % 5000 == 0) begin
        replay_window = (k % 10000 == 0) ? 64 : 200;
        replay_threshold = (k % 10000 == 0) ? 6 : 40;
      end
      if (k == RandomCycles / 2 + 77) apply_reset(2);
      step();
    end
    random_on = 1'b0;
    repeat (10) step();
    replay_window = 1024;
    replay_threshold = 16;

    throttle_case(40, 10, 20);
    throttle_case(1, 0, 30);
    throttle_case(17, 3, 5);
    throttle_case(0, 0, 30);

    $display("%0d cycles with a clear, %0d with a cancel, %0d loads squashed (%0d as the outcome came), %0d dropped, %0d demotions, %0d resolutions flushed",
             clears, cancels, squashed_loads, squashed_at_outcome, dropped_loads, demotions, res_flushed);
    if (cancels == 0 || dropped_loads == 0 || demotions == 0 || res_flushed == 0)
      fail("random run did not reach cancels, dropped loads, demotions and flushed resolutions");
    if (squashed_at_outcome == 0) fail("random run squashed no load in the cycle of its outcome");
    if (errors == 0) begin
      $display("PASS tb_dsc_replay");
      $finish;
    end else begin
      $display("FAIL tb_dsc_replay: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  initial begin
    #(10 * MaxCycles);
    $display("FAIL tb_dsc_replay: watchdog");
    $fatal(1);
  end

endmodule
