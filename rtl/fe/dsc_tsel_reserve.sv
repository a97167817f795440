// =============================================================================
// dsc_tsel_reserve.sv : resource reservation for thread select
// =============================================================================

module dsc_tsel_reserve
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Candidate bundle of each thread, and the need of each of its lanes
    input bundle_need_t [NumThreads-1:0] cand_need,
    input bundle_need_t [NumThreads-1:0][BundleWidth-1:0] cand_lane_need,
    input logic [NumThreads-1:0][BundleWidth-1:0] cand_lanes,

    // Bundle selected this cycle, entering R1 next cycle
    input logic    select_valid,
    input thread_t select_thread,

    // Threads whose open tail row dispatch closes this cycle
    input logic [NumThreads-1:0] tail_drop,

    // Threads whose bundles in R1 to D are squashed this cycle
    input logic [NumThreads-1:0] squash,

    // Mispredicts of this cycle that name a checkpoint
    input logic     [NumThreads-1:0]      repair,
    input ckpt_id_t [NumThreads-1:0]      repair_ckpt,
    input logic     [NumThreads-1:0][1:0] repair_exit,

    // Bundle in dispatch
    input logic                        dispatch_valid,
    input thread_t                     dispatch_thread,
    input logic      [BundleWidth-1:0] dispatch_lanes,
    input ckpt_ref_t [BundleWidth-1:0] dispatch_ckpt,

    dsc_avail_if.tsel avail_if,
    dsc_ctrl_if.unit  ctrl_if,

    output logic [NumThreads-1:0]                  fits,
    output logic [NumThreads-1:0][BundleWidth-1:0] lanes_fit,
    output logic [NumThreads-1:0][            7:0] occupancy
);

  // The bundles in R1, in R2 and R3 (one cycle), in D and in the cycle after D
  // are not yet counted by the resource owners
  localparam int InFlightStages = 4;

  // A tail row with one free slot is held until its last column commits, and a
  // full bundle beside it needs two more rows, so smaller caps are raised to
  // these floors to keep the thread selectable. ROB caps above RobCapCeiling
  // are lowered to it, so that the other thread always finds its floor free.
  localparam int SchedCapFloor = BundleWidth;

  typedef logic [7:0] amount_t;
  typedef logic signed [9:0] budget_t;

  typedef struct packed {
    thread_t      thread;
    bundle_need_t need;
  } flight_t;

  function automatic amount_t rows_for(amount_t uops, logic [RobColWidth:0] tail_slots);
    amount_t beyond;
    beyond = uops - amount_t'(tail_slots);
    return (uops > amount_t'(tail_slots)) ? ((beyond + 8'd3) >> 2) : '0;
  endfunction

  // ===========================================================================
  // Bundles in flight
  // ===========================================================================

  // Amounts of one thread's bundles in flight, each the sum that a check reads
  typedef struct packed {
    amount_t uops;
    amount_t bank0;
    amount_t bank1;
    amount_t memory;
    amount_t fpu;
    amount_t pair;
    amount_t loads;
    amount_t stores;
  } tally_t;

  // The same amounts of one bundle, at most BundleWidth each
  typedef logic [2:0] part_t;

  typedef struct packed {
    part_t uops;
    part_t bank0;
    part_t bank1;
    part_t memory;
    part_t fpu;
    part_t pair;
    part_t loads;
    part_t stores;
  } bundle_tally_t;

  // Amounts of both threads' bundles in flight for the shared bank rooms
  typedef struct packed {
    amount_t bank0;
    amount_t bank1;
    amount_t memory;
    amount_t fpu;
    amount_t pair;
  } shared_t;

  // Tags leave the count from R1, so no tally holds them
  // verilator lint_off UNUSEDSIGNAL
  function automatic bundle_tally_t tally_of(bundle_need_t need);
    bundle_tally_t tally;
    tally.uops   = need.uops;
    tally.bank0  = need.muldiv + need.alu;
    tally.bank1  = need.control + need.alu;
    tally.memory = need.memory;
    tally.fpu    = need.fpu;
    tally.pair   = need.muldiv + need.control + need.alu;
    tally.loads  = need.loads;
    tally.stores = need.stores;
    return tally;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic bundle_tally_t tally_add(bundle_tally_t a, bundle_tally_t b);
    bundle_tally_t sum;
    sum.uops   = a.uops + b.uops;
    sum.bank0  = a.bank0 + b.bank0;
    sum.bank1  = a.bank1 + b.bank1;
    sum.memory = a.memory + b.memory;
    sum.fpu    = a.fpu + b.fpu;
    sum.pair   = a.pair + b.pair;
    sum.loads  = a.loads + b.loads;
    sum.stores = a.stores + b.stores;
    return sum;
  endfunction

  function automatic tally_t tally_step(tally_t base, bundle_tally_t enter, bundle_tally_t leave);
    tally_t sum;
    sum.uops   = base.uops + amount_t'(enter.uops) - amount_t'(leave.uops);
    sum.bank0  = base.bank0 + amount_t'(enter.bank0) - amount_t'(leave.bank0);
    sum.bank1  = base.bank1 + amount_t'(enter.bank1) - amount_t'(leave.bank1);
    sum.memory = base.memory + amount_t'(enter.memory) - amount_t'(leave.memory);
    sum.fpu    = base.fpu + amount_t'(enter.fpu) - amount_t'(leave.fpu);
    sum.pair   = base.pair + amount_t'(enter.pair) - amount_t'(leave.pair);
    sum.loads  = base.loads + amount_t'(enter.loads) - amount_t'(leave.loads);
    sum.stores = base.stores + amount_t'(enter.stores) - amount_t'(leave.stores);
    return sum;
  endfunction

  // The uops, loads and stores are counted per thread alone
  // verilator lint_off UNUSEDSIGNAL
  function automatic shared_t shared_step(shared_t base, tally_t own, tally_t other,
                                          bundle_tally_t enter);
    shared_t sum;
    sum.bank0  = base.bank0 + own.bank0 + other.bank0 + amount_t'(enter.bank0);
    sum.bank1  = base.bank1 + own.bank1 + other.bank1 + amount_t'(enter.bank1);
    sum.memory = base.memory + own.memory + other.memory + amount_t'(enter.memory);
    sum.fpu    = base.fpu + own.fpu + other.fpu + amount_t'(enter.fpu);
    sum.pair   = base.pair + own.pair + other.pair + amount_t'(enter.pair);
    return sum;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Stage records of R2 and R3, D and the cycle after D. The bundle in R1 is
  // known by its thread alone, one bit per thread.
  logic         [    NumThreads-1:0] front_for;
  logic         [InFlightStages-1:1] stage_valid;
  flight_t                           stage          [1:InFlightStages-1];

  // Both candidates' needs are registered and R1 keeps the thread, so the
  // select reaches no wide mux here
  bundle_need_t [    NumThreads-1:0] entered;
  thread_t                           entered_thread;
  flight_t                           front_record;

  always_ff @(posedge clk) begin
    entered        <= cand_need;
    entered_thread <= select_thread;
  end

  assign front_record = '{thread: entered_thread, need: entered[entered_thread]};

  // A squashed bundle leaves the counts at the next edge. A repair's first
  // correct-path bundle is picked in repair cycle 1, and the dead bundles of
  // its wrong path would otherwise still hold its bank room and caps.
  logic [InFlightStages-2:0] stage_live;

  assign stage_live[0] = (front_for & ~squash) != '0;
  for (genvar s = 1; s < InFlightStages - 1; s++) begin : g_live
    assign stage_live[s] = stage_valid[s] && !squash[stage[s].thread];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_for   <= '0;
      stage_valid <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        front_for[t] <= select_valid && (select_thread == thread_t'(t));
      end
      stage_valid <= stage_live;
    end
  end

  always_ff @(posedge clk) begin
    stage[1] <= front_record;
    for (int s = 2; s < InFlightStages; s++) begin
      stage[s] <= stage[s-1];
    end
  end

  // Sums per thread over R1 to the cycle after D are kept in registers, and so
  // are the bank sums of both threads, so that the room check starts at
  // registers. The next sums are formed for every lane count of each candidate
  // from its lane needs, and the select and the candidate's last lane pick one
  // of them, as they pick the queue's next state. Tags are popped in R1, so
  // only the bundle in R1 counts for them. A squash empties the sums of its
  // thread before the bundle picked in the same cycle enters, because every
  // bundle that stays counted is squashed with it or is past D and leaves the
  // count.
  tally_t  [NumThreads-1:0] fly;
  shared_t                  both_fly;
  tally_t  [NumThreads-1:0] held_next;
  tally_t  [NumThreads-1:0] fly_next;
  shared_t                  shared_next;
  shared_t                  both_next;
  shared_t [NumThreads-1:0] both_taken;
  logic    [NumThreads-1:0] take;

  assign shared_next = shared_step('0, held_next[0], held_next[1], '0);
  assign both_next   = ((take != '0) ? '0 : shared_next) | both_taken[0] | both_taken[1];

  for (genvar t = 0; t < NumThreads; t++) begin : g_fly
    logic                            leaving;
    bundle_tally_t                   leave;
    bundle_tally_t [BundleWidth-1:0] prefix;
    logic          [BundleWidth-1:0] last;
    logic          [BundleWidth-1:0] taken_at;

    assign take[t] = select_valid && (select_thread == thread_t'(t));
    assign leaving = stage_valid[InFlightStages-1]
        && (stage[InFlightStages-1].thread == thread_t'(t));
    assign leave = leaving ? tally_of(stage[InFlightStages-1].need) : '0;
    assign held_next[t] = squash[t] ? '0 : tally_step(fly[t], '0, leave);

    assign prefix[0] = tally_of(cand_lane_need[t][0]);
    for (genvar k = 1; k < BundleWidth; k++) begin : g_prefix
      assign prefix[k] = tally_add(prefix[k-1], tally_of(cand_lane_need[t][k]));
    end

    assign last = cand_lanes[t] & ~(cand_lanes[t] >> 1);
    assign taken_at = {BundleWidth{take[t]}} & last;

    always_comb begin
      fly_next[t] = take[t] ? '0 : held_next[t];
      for (int k = 0; k < BundleWidth; k++) begin
        fly_next[t] = fly_next[t]
            | ({$bits(tally_t) {taken_at[k]}} & tally_step(held_next[t], prefix[k], '0));
      end
    end

    // Both threads' sums with this thread's candidate
    always_comb begin
      both_taken[t] = '0;
      for (int k = 0; k < BundleWidth; k++) begin
        both_taken[t] = both_taken[t]
            | ({$bits(shared_t) {taken_at[k]}} & shared_step(shared_next, '0, '0, prefix[k]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fly      <= '0;
      both_fly <= '0;
    end else begin
      fly      <= fly_next;
      both_fly <= both_next;
    end
  end

  // ===========================================================================
  // ROB rows left by a repair
  // ===========================================================================

  // Each exit of a checkpoint keeps the thread's ROB rows up to the last lane
  // naming it, as they stood when that lane's bundle was in D. Rows are taken
  // in program order and older rows leave only by commit, so the record bounds
  // the rows up to the branch's row from then on, and the smaller of the
  // record and the count of the resolution cycle bounds what the squash
  // leaves.
  typedef logic [RobRowWidth:0] rows_t;

  rows_t   [    NumThreads-1:0][CkptsPerThread-1:0][TraceExits-1:0] rows_record;
  logic    [CkptsPerThread-1:0][    TraceExits-1:0]                 named;
  rows_t   [CkptsPerThread-1:0][    TraceExits-1:0]                 named_rows;
  rows_t   [   BundleWidth-1:0]                                     lane_rows;
  amount_t                                                          dispatch_rows;
  logic    [    NumThreads-1:0]                                     repair_q;
  logic    [    NumThreads-1:0]                                     rows_window_q;
  amount_t [    NumThreads-1:0]                                     rows_left_q;
  budget_t [    NumThreads-1:0]                                     pool_left_q;

  always_comb begin
    for (int k = 0; k < BundleWidth; k++) begin
      lane_rows[k] = rows_t'(avail_if.rows_used[dispatch_thread])
          + rows_t'(rows_for(amount_t'(k + 1), avail_if.tail_slots[dispatch_thread]));
    end
    dispatch_rows =
        rows_for(amount_t'($countones(dispatch_lanes)), avail_if.tail_slots[dispatch_thread]);
    named = '0;
    named_rows = '0;
    for (int c = 0; c < CkptsPerThread; c++) begin
      for (int k = 0; k < BundleWidth; k++) begin
        if (dispatch_lanes[k] && dispatch_ckpt[k].valid && dispatch_ckpt[k].id == ckpt_id_t'(c))
        begin
          named[c][dispatch_ckpt[k].exit] = 1'b1;
          named_rows[c][dispatch_ckpt[k].exit] = lane_rows[k];
        end
      end
    end
  end

  // Reset to the largest count, so that an unwritten record bounds nothing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_record <= '1;
    end else if (dispatch_valid) begin
      for (int c = 0; c < CkptsPerThread; c++) begin
        for (int e = 0; e < TraceExits; e++) begin
          if (named[c][e]) begin
            rows_record[dispatch_thread][c][e] <= named_rows[c][e];
          end
        end
      end
    end
  end

  // The row bound also serves repair cycle 2, because the squashed rows are in
  // the registered pool only from cycle 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_q      <= '0;
      rows_window_q <= '0;
    end else begin
      repair_q      <= repair;
      rows_window_q <= repair | repair_q;
    end
  end

  // The pool left is the pool of the resolution cycle with the rows beyond the
  // bound added back, of this thread and of the other thread when it repairs
  // in the same cycle, and the other thread's bundle in D taken out. The
  // squashed rows are back in the registered pool in cycle 3, before the
  // bundle picked in repair cycle 1 or 2 is in D. For cycle 2 the rows of the
  // other thread's bundle in D in cycle 1 are taken out as well.
  rows_t [NumThreads-1:0] rows_freed;

  for (genvar t = 0; t < NumThreads; t++) begin : g_left
    localparam int Other = NumThreads - 1 - t;

    rows_t rows_recorded;
    rows_t rows_held;
    rows_t rows_left;
    logic  other_dispatch;

    assign rows_recorded = rows_record[t][repair_ckpt[t]][repair_exit[t]];
    assign rows_held = rows_t'(avail_if.rows_used[t]);
    assign rows_left = (rows_recorded < rows_held) ? rows_recorded : rows_held;
    assign rows_freed[t] = rows_held - rows_left;
    assign other_dispatch = dispatch_valid && (dispatch_thread == thread_t'(Other));

    always_ff @(posedge clk) begin
      if (repair[t]) begin
        rows_left_q[t] <= amount_t'(rows_left);
        pool_left_q[t] <= budget_t'({2'b0, amount_t'(avail_if.rows_free)})
            + budget_t'({2'b0, amount_t'(rows_freed[t])})
            + (repair[Other] ? budget_t'({2'b0, amount_t'(rows_freed[Other])}) : '0)
            - (other_dispatch ? budget_t'({2'b0, dispatch_rows}) : '0);
      end else if (repair_q[t] && other_dispatch) begin
        pool_left_q[t] <= pool_left_q[t] - budget_t'({2'b0, dispatch_rows});
      end
    end
  end

  // ===========================================================================
  // Bank entries left by a repair
  // ===========================================================================

  // Each checkpoint keeps its thread's entries per bank up to the last lane
  // naming it, as they stood when that lane's bundle was in D, with the lanes
  // of the bundle counted in the banks that the steering gave them. Each
  // covered branch and every older uop are held from the next cycle on, and
  // no entry returns once it leaves, so every later count of the thread's
  // entries also bounds them. The record keeps the smallest of these, and the
  // smaller of the record and the count of the resolution cycle bounds what
  // the squash leaves in each bank.
  typedef logic [BankIndexWidth-1:0] entries_t;

  // Only the integer banks hold a repair's wrong path long enough to matter
  localparam int BoundBanks = 2;

  entries_t [    NumThreads-1:0][CkptsPerThread-1:0][BoundBanks-1:0] bank_record;
  entries_t [   BundleWidth-1:0][    BoundBanks-1:0]                 lane_entries;
  entries_t [    BoundBanks-1:0]                                     dispatch_entries;
  logic     [CkptsPerThread-1:0]                                     bank_named;
  entries_t [CkptsPerThread-1:0][    BoundBanks-1:0]                 named_entries;
  budget_t  [    NumThreads-1:0][    BoundBanks-1:0]                 room_left_q;
  budget_t  [    NumThreads-1:0][    BoundBanks-1:0]                 other_room_left_q;
  // The bound itself is kept for the top checker
  // verilator lint_off UNUSEDSIGNAL
  entries_t [    NumThreads-1:0][    BoundBanks-1:0]                 left_q;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    dispatch_entries = '0;
    for (int k = 0; k < BundleWidth; k++) begin
      for (int b = 0; b < BoundBanks; b++) begin
        dispatch_entries[b] = dispatch_entries[b]
            + entries_t'(dispatch_lanes[k] && (avail_if.lane_bank[k] == 2'(b)));
        lane_entries[k][b] = avail_if.bank_held[b][dispatch_thread] + dispatch_entries[b];
      end
    end
    for (int c = 0; c < CkptsPerThread; c++) begin
      bank_named[c] = named[c] != '0;
      named_entries[c] = '0;
      for (int k = 0; k < BundleWidth; k++) begin
        if (dispatch_lanes[k] && dispatch_ckpt[k].valid && dispatch_ckpt[k].id == ckpt_id_t'(c))
        begin
          named_entries[c] = lane_entries[k];
        end
      end
    end
  end

  // Reset to the largest count, so that an unwritten record bounds nothing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_record <= '1;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        for (int c = 0; c < CkptsPerThread; c++) begin
          for (int b = 0; b < BoundBanks; b++) begin
            if (avail_if.bank_held[b][t] < bank_record[t][c][b]) begin
              bank_record[t][c][b] <= avail_if.bank_held[b][t];
            end
          end
          if (dispatch_valid && (dispatch_thread == thread_t'(t)) && bank_named[c]) begin
            bank_record[t][c] <= named_entries[c];
          end
        end
      end
    end
  end

  // The other thread's entries are those of the resolution cycle with its
  // bundle in D added, because that bundle is written before repair cycle 1.
  // The rooms that the bound gives follow the rule of the bank rooms, with
  // the bound as own and the other thread's entries as other, and are
  // registered as such, so that no adder comes ahead of the room check.
  for (genvar t = 0; t < NumThreads; t++) begin : g_bank_left
    localparam int Other = NumThreads - 1 - t;

    logic other_dispatch;

    assign other_dispatch = dispatch_valid && (dispatch_thread == thread_t'(Other));

    always_ff @(posedge clk) begin
      if (repair[t]) begin
        for (int b = 0; b < BoundBanks; b++) begin
          entries_t recorded;
          entries_t held;
          entries_t left;
          entries_t other_held;
          entries_t left_share;
          entries_t other_share;
          recorded = bank_record[t][repair_ckpt[t]][b];
          held = avail_if.bank_held[b][t];
          left = (recorded < held) ? recorded : held;
          other_held = avail_if.bank_held[b][Other] + (other_dispatch ? dispatch_entries[b] : '0);
          left_share = share_of(left);
          other_share = share_of(other_held);
          left_q[t][b] <= left;
          room_left_q[t][b] <= budget_t'(BankEntries) - budget_t'({5'b0, left})
              - budget_t'({5'b0, other_share});
          other_room_left_q[t][b] <= budget_t'(BankEntries) - budget_t'({5'b0, other_held})
              - budget_t'({5'b0, left_share});
        end
      end
    end
  end

  // ===========================================================================
  // Checks per thread
  // ===========================================================================

  // Bank entries a thread may take are shared with the other thread's bundles in
  // flight, and integer ALU uops may land in bank 0 or 1, so both count against
  // either bank. What is left for the candidate is worked out from registered
  // counts first, and every bundle size is checked against it at once, so that
  // only small compares follow the window and the size it settles on.

  // A bank's room for a thread is BankEntries - own - max(other, BankShare), so
  // a room of ShareRoom or more means the thread holds no more than its share
  localparam int ShareRoom = BankEntries - 2 * BankShare;

  function automatic budget_t remaining(amount_t total, amount_t used);
    return budget_t'({2'b0, total}) - budget_t'({2'b0, used});
  endfunction

  // Total against a cap raised to low and lowered to high, where low is below
  // high. The cap meets a single compare and no clamp mux.
  function automatic logic within_cap(amount_t total, amount_t cap, amount_t low, amount_t high);
    return (total <= low) || ((total <= cap) && (total <= high));
  endfunction

  // Lane needs are single flags, so the count of the first k+1 lanes is kept
  // as a thermometer (bit j set for at least j+1 flags) and met by a
  // thermometer of the budget, which leaves no adder after the lane window
  typedef logic [BundleWidth-1:0] therm_t;

  function automatic therm_t below_budget(budget_t budget);
    therm_t below;
    for (int j = 0; j < BundleWidth; j++) begin
      below[j] = budget[9] || (budget < budget_t'(j + 1));
    end
    return below;
  endfunction

  // The same thermometer of total less used, with the room input met by one
  // compare against the sums from registers
  function automatic therm_t below_sum(budget_t total, amount_t used);
    therm_t below;
    for (int j = 0; j < BundleWidth; j++) begin
      below[j] = total < budget_t'({2'b0, used}) + budget_t'(j + 1);
    end
    return below;
  endfunction

  function automatic logic fits_therm(therm_t count, therm_t below, logic overdrawn);
    return !overdrawn && ((count & below) == '0);
  endfunction

  function automatic therm_t therm_step(therm_t count, logic flag);
    return flag ? {count[BundleWidth-2:0], 1'b1} | count : count;
  endfunction

  function automatic entries_t share_of(entries_t held);
    return (held > entries_t'(BankShare)) ? held : entries_t'(BankShare);
  endfunction

  // Bank room after both threads' bundles in flight. The other thread's
  // bundles land first in the part of its share that it does not hold, which
  // follows from the two rooms: the other room less ShareRoom while this
  // thread is within its share, and the other room less this one otherwise.
  // The room left is the smaller of the room past this thread's own bundles
  // and the room past both threads' bundles with that part added back, where
  // a negative part counts as none, and never below what this thread's own
  // share keeps for it. That part of the share is the room less the smaller
  // of the other room and ShareRoom, and none when that is negative, so it
  // overdraws the bank only past this thread's own uops. The result is the
  // overdrawn flag above the thermometer of sizes that do not fit.
  function automatic logic [BundleWidth:0] bank_check(amount_t room, amount_t other_room,
                                                      amount_t own, amount_t flight);
    amount_t share_room;
    budget_t kept_room;
    therm_t  own_below;
    therm_t  both_below;
    therm_t  share_below;
    therm_t  kept_below;
    logic    overdrawn;
    share_room = (room >= amount_t'(ShareRoom)) ? room + other_room - amount_t'(ShareRoom)
        : other_room;
    kept_room = (other_room >= amount_t'(ShareRoom)) ? remaining(room, amount_t'(ShareRoom))
        : remaining(room, other_room);
    own_below = below_sum(budget_t'({2'b0, room}), own);
    both_below = below_sum(budget_t'({2'b0, room}), flight);
    share_below = below_sum(budget_t'({2'b0, share_room}), flight);
    kept_below = below_sum(kept_room, own);
    overdrawn = (room < own) || ((room < flight) && (share_room < flight)
        && (kept_room < budget_t'({2'b0, own})) && (own != '0));
    return {overdrawn, own_below | (both_below & share_below & kept_below)};
  endfunction

  for (genvar t = 0; t < NumThreads; t++) begin : g_check
    localparam int Other = NumThreads - 1 - t;

    // The pair is read from both threads' sums
    // verilator lint_off UNUSEDSIGNAL
    tally_t                    own;
    // verilator lint_on UNUSEDSIGNAL
    amount_t                   rob_cap;
    amount_t                   sched_cap;
    shared_t                   both;
    amount_t                   own_int;
    amount_t                   own_fp;
    amount_t                   rows_other;
    budget_t                   int_left;
    budget_t                   fp_left;
    therm_t                    int_below;
    therm_t                    fp_below;
    budget_t                   pair_left;
    budget_t                   repair_pair_left;
    logic                      repair_pair_usable;
    therm_t                    pair_below;
    logic                      pair_overdrawn;
    logic    [ BoundBanks-1:0] repair_usable;
    amount_t [ BoundBanks-1:0] repair_rooms;
    budget_t                   loads_left;
    budget_t                   stores_left;
    logic    [BundleWidth-1:0] fits_size;

    // Per need: int, fp, bank 0, bank 1, pair, memory, fpu, loads, stores
    localparam int Needs = 9;

    therm_t  [      Needs-1:0]            below;
    logic    [      Needs-1:0]            overdrawn;
    logic    [BundleWidth-1:0][Needs-1:0] flag;
    therm_t  [BundleWidth-1:0][Needs-1:0] count;
    amount_t [   NumBanks-1:0]            own_flight;
    amount_t [   NumBanks-1:0]            flight;
    therm_t  [   NumBanks-1:0]            bank_below;
    // Only banks 2 and 3 read their flag
    // verilator lint_off UNUSEDSIGNAL
    logic    [   NumBanks-1:0]            bank_overdrawn;
    // verilator lint_on UNUSEDSIGNAL

    // In flight from R1 to the cycle after D
    assign own = fly[t];
    assign both = both_fly;
    assign own_int = front_for[t] ? amount_t'(entered[t].int_dsts) : '0;
    assign own_fp = front_for[t] ? amount_t'(entered[t].fp_dsts) : '0;

    assign rob_cap = amount_t'(ctrl_if.rob_cap[t]);
    assign sched_cap = amount_t'(ctrl_if.sched_cap[t]);
    assign rows_other = rows_for(fly[Other].uops, avail_if.tail_slots[Other]);
    assign int_left = remaining(amount_t'(avail_if.int_free[t]), own_int);
    assign fp_left = remaining(amount_t'(avail_if.fp_free[t]), own_fp);

    // The wrong path's tags return only when the heads are restored in repair
    // cycle 1, so in that cycle the tags are also judged by the counts after
    // the restore, and each class fits when either count covers it. The
    // thread has no bundle in R1 in that cycle.
    assign int_below = below_budget(int_left)
        & (repair_q[t] ? below_budget(budget_t'({2'b0, avail_if.int_free_repair[t]})) : '1);
    assign fp_below = below_budget(fp_left)
        & (repair_q[t] ? below_budget(budget_t'({2'b0, avail_if.fp_free_repair[t]})) : '1);
    assign pair_left = remaining(
        amount_t'(avail_if.bank_free[0][t]) + amount_t'(avail_if.bank_free[1][t]), both.pair
    );
    assign repair_pair_left = remaining(repair_rooms[0] + repair_rooms[1], both.pair);
    assign repair_pair_usable = repair_usable[0] && repair_usable[1];
    assign pair_below = below_budget(pair_left)
        & (repair_pair_usable ? below_budget(repair_pair_left) : '1);
    assign pair_overdrawn = pair_left[9] && (!repair_pair_usable || repair_pair_left[9]);
    assign loads_left = remaining(amount_t'(avail_if.load_credits[t]), own.loads);
    assign stores_left = remaining(amount_t'(avail_if.store_credits[t]), own.stores);

    // Uops in flight per bank
    assign own_flight = {own.fpu, own.memory, own.bank1, own.bank0};
    assign flight = {both.fpu, both.memory, both.bank1, both.bank0};

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      amount_t room;
      amount_t other_room;
      therm_t  shown_below;
      logic    shown_overdrawn;

      assign room = amount_t'(avail_if.bank_free[b][t]);
      assign other_room = amount_t'(avail_if.bank_free[b][Other]);
      assign {shown_overdrawn, shown_below} = bank_check(
          room, other_room, own_flight[b], flight[b]
      );

      if (b < BoundBanks) begin : g_bound
        // A room is at most BankEntries, so bit 8 is never read
        // verilator lint_off UNUSEDSIGNAL
        budget_t repair_room;
        budget_t repair_other_room;
        // verilator lint_on UNUSEDSIGNAL
        therm_t  left_below;
        logic    left_overdrawn;

        // In repair cycle 1 the rooms are also judged by the bound of the
        // repair, from registers alone. A bound that leaves either room
        // negative is not used. The bank fits when either judgement finds
        // room.
        assign repair_room = room_left_q[t][b];
        assign repair_other_room = other_room_left_q[t][b];
        assign repair_usable[b] = repair_q[t] && !repair_room[9] && !repair_other_room[9];
        assign repair_rooms[b] = amount_t'(repair_room);
        assign {left_overdrawn, left_below} = bank_check(
            amount_t'(repair_room), amount_t'(repair_other_room), own_flight[b], flight[b]
        );

        assign bank_below[b] = shown_below & (repair_usable[b] ? left_below : '1);
        assign bank_overdrawn[b] = shown_overdrawn && (!repair_usable[b] || left_overdrawn);
      end else begin : g_shown
        assign bank_below[b] = shown_below;
        assign bank_overdrawn[b] = shown_overdrawn;
      end
    end

    assign below = {
      below_budget(stores_left),
      below_budget(loads_left),
      bank_below[3],
      bank_below[2],
      pair_below,
      bank_below[1],
      bank_below[0],
      fp_below,
      int_below
    };
    // Banks 0 and 1 are overdrawn only by the count of every ALU uop in flight
    // against both, and their sum checks the ALU uops, so a bundle without a
    // uop fixed to one of them is not held back
    assign overdrawn = {
      stores_left[9],
      loads_left[9],
      bank_overdrawn[3],
      bank_overdrawn[2],
      pair_overdrawn,
      1'b0,
      1'b0,
      fp_left[9] && !repair_q[t],
      int_left[9] && !repair_q[t]
    };

    for (genvar k = 0; k < BundleWidth; k++) begin : g_flag
      assign flag[k] = {
        cand_lane_need[t][k].stores[0],
        cand_lane_need[t][k].loads[0],
        cand_lane_need[t][k].fpu[0],
        cand_lane_need[t][k].memory[0],
        cand_lane_need[t][k].muldiv[0] | cand_lane_need[t][k].control[0]
            | cand_lane_need[t][k].alu[0],
        cand_lane_need[t][k].control[0],
        cand_lane_need[t][k].muldiv[0],
        cand_lane_need[t][k].fp_dsts[0],
        cand_lane_need[t][k].int_dsts[0]
      };
    end

    for (genvar n = 0; n < Needs; n++) begin : g_count
      assign count[0][n] = therm_step('0, flag[0][n]);
      for (genvar k = 1; k < BundleWidth; k++) begin : g_lane
        assign count[k][n] = therm_step(count[k-1][n], flag[k][n]);
      end
    end

    for (genvar k = 0; k < BundleWidth; k++) begin : g_size
      amount_t uops;
      amount_t rows_own_open;
      amount_t rows_own_cut;
      logic    cap_ok_open;
      logic    cap_ok_cut;
      logic    free_ok_open;
      logic    free_ok_cut;
      logic    repair_cap_ok;
      logic    repair_free_ok;
      logic    rob_ok;
      logic    sched_ok;
      logic [Needs-1:0] room;

      // A bundle of k+1 lanes holds k+1 uops, so ROB rows and scheduler entries
      // do not wait for the window
      assign uops = own.uops + amount_t'(k + 1);
      assign rows_own_open = rows_for(uops, avail_if.tail_slots[t]);
      assign rows_own_cut = rows_for(uops, '0);

      // A flush in the select cycle closes the thread's tail row before the
      // bundle reaches D, so its free columns are not counted. The flush only
      // picks between compares that are already settled.
      assign cap_ok_open = within_cap(
          amount_t'(avail_if.rows_used[t]) + rows_own_open,
          rob_cap,
          amount_t'(RobCapFloor),
          amount_t'(RobCapCeiling)
      );
      assign cap_ok_cut = within_cap(
          amount_t'(avail_if.rows_used[t]) + rows_own_cut,
          rob_cap,
          amount_t'(RobCapFloor),
          amount_t'(RobCapCeiling)
      );
      assign free_ok_open = rows_own_open + rows_other <= amount_t'(avail_if.rows_free);
      assign free_ok_cut = rows_own_cut + rows_other <= amount_t'(avail_if.rows_free);

      // In repair cycles 1 and 2 the cap and the pool are also judged by the
      // bound of the repair, from registers, and each passes when either
      // judgement does. The bound takes the tail row as closed, as the flush
      // leaves it.
      assign repair_cap_ok = rows_window_q[t] && within_cap(
          rows_left_q[t] + rows_own_cut, rob_cap, amount_t'(RobCapFloor), amount_t'(RobCapCeiling)
      );
      assign repair_free_ok = rows_window_q[t]
          && (budget_t'({2'b0, rows_own_cut + rows_other}) <= pool_left_q[t]);
      assign rob_ok = tail_drop[t]
          ? ((cap_ok_cut || repair_cap_ok) && (free_ok_cut || repair_free_ok))
          : ((cap_ok_open || repair_cap_ok) && (free_ok_open || repair_free_ok));
      assign sched_ok = within_cap(
          amount_t'(avail_if.sched_used[t]) + uops, sched_cap, amount_t'(SchedCapFloor), '1
      );
      for (genvar n = 0; n < Needs; n++) begin : g_room
        assign room[n] = fits_therm(count[k][n], below[n], overdrawn[n]);
      end

      assign fits_size[k] = rob_ok && sched_ok && (room == '1);
    end

    // Needs grow with the lane count, so the bundle fits when every prefix
    // that it holds fits; this keeps the lane count off the select
    assign fits[t] = cand_lanes[t][0] && ((~cand_lanes[t] | fits_size) == '1);
    assign lanes_fit[t] = fits_size;
    assign occupancy[t] = amount_t'(avail_if.sched_used[t]) + own.uops;
  end

endmodule
