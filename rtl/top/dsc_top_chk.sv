// =============================================================================
// dsc_top_chk.sv : repair, wakeup and squash checks at the ports
// =============================================================================

module dsc_top_chk
  import dsc_pkg::*;
#(
    parameter int SelectChecks = 11,
    parameter int IntBanks     = 2
) (
    input logic                           clk,
    input logic                           rst_n,
`ifndef DSC_LITE
    input logic                           presetn,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic       [ ApbAddrWidth-1:0] paddr,
    input logic       [  RobRowWidth-1:0] pwdata,
    input logic       [  CommitWidth-1:0] commit_valid,
    input commit_t    [  CommitWidth-1:0] commit,
    input age_t       [   NumThreads-1:0] flush_age,
    input logic       [  BundleWidth-1:0] dispatch_valid,
    input sched_write_t [BundleWidth-1:0] dispatch,
    input logic                           treq_valid,
    input thread_t                        treq_thread,
    input logic       [   NumThreads-1:0] treq_ready,
    input logic                           tresp_valid,
    input thread_t                        tresp_thread,
    input logic                           tresp_hit,
    input logic                           bundle_valid,
    input thread_t                        bundle_thread,
    input logic       [   NumThreads-1:0] flush_all,
    input logic       [   NumThreads-1:0] rename_hold,
    input logic       [   NumThreads-1:0] select_line,
    input logic       [   NumThreads-1:0] select_eligible,
    input logic       [   NumThreads-1:0] select_fits_first,
    input logic       [   NumThreads-1:0][SelectChecks-1:0] select_room_first,
    input logic       [   IntBanks-1:0][NumThreads-1:0][BankIndexWidth-1:0] bank_held,
`endif
    input logic       [NumIssuePorts-1:0] iss_valid,
    input issue_t     [NumIssuePorts-1:0] iss,
    input poison_t                        poison_cancel,
    input logic       [   NumThreads-1:0] res_valid,
    input resolve_t   [   NumThreads-1:0] res,
    input logic       [  BundleWidth-1:0] lsq_alloc_valid,
    input lsq_alloc_t [  BundleWidth-1:0] lsq_alloc,
    input logic       [   NumThreads-1:0] flush_valid,
    input logic       [   NumThreads-1:0] select_take,
    input logic       [   NumThreads-1:0] bound_repair,
    input logic       [   NumThreads-1:0][IntBanks-1:0][BankIndexWidth-1:0] bound_left,
    input logic       [     IntBanks-1:0][NumThreads-1:0][BankIndexWidth-1:0] bank_count
);

  // Event counts and latencies go to the testbench, which prints them and
  // fails a suite whose expected event never occurred
  import "DPI-C" function void dsc_chk_event(
    input string name,
    input int    value
  );

  localparam int PortI0 = 0;
  localparam int PortI3 = 3;
  localparam int PortLd0 = 4;
  localparam int PortLd1 = 5;
  localparam int Candidates = 32;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Accepted mispredicts
  // ===========================================================================

  logic [NumThreads-1:0] mispredict_shown;
  logic [NumThreads-1:0] mispredict_taken;

  for (genvar t = 0; t < NumThreads; t++) begin : g_resolution
    assign mispredict_shown[t] = res_valid[t] && res[t].mispredict;
    assign mispredict_taken[t] = mispredict_shown[t] && ((res[t].poison & poison_cancel) == '0)
        && !flush_valid[t];
  end

  // ===========================================================================
  // Squash of the D-stage bundle and select under a cancel
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_flush
    for (genvar i = 0; i < BundleWidth; i++) begin : g_lane
      a_no_notice_in_flush :
      assert property (flush_valid[t] |-> !(lsq_alloc_valid[i] && lsq_alloc[i].thread == thread_t'(t)));
    end
  end

  for (genvar p = 0; p < NumIssuePorts; p++) begin : g_port
    a_no_select_under_cancel :
    assert property (iss_valid[p] |-> (iss[p].poison & poison_cancel) == '0);
  end

  // ===========================================================================
  // Bank bound of a repair
  // ===========================================================================

  // Thread select judges a repairing thread's banks in repair cycle 1 by a
  // bound of the entries that the squash of that cycle leaves, registered in
  // cycle 0, so the entries counted from cycle 2 must stay within it. A pick
  // in cycle 1 while the bound is below the entries still held is counted, by
  // the mask of those banks.
  logic [NumThreads-1:0][IntBanks-1:0] bound_below;

  for (genvar t = 0; t < NumThreads; t++) begin : g_bank_bound
    for (genvar b = 0; b < IntBanks; b++) begin : g_bank
      a_bank_left :
      assert property (bound_repair[t] |=> bank_count[b][t] <= $past(bound_left[t][b]))
      else $error("thread %0d: %0d entries of bank %0d left by a repair, bound %0d", t,
                  bank_count[b][t], b, $past(bound_left[t][b]));
    end
  end

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      for (int b = 0; b < IntBanks; b++) begin
        bound_below[t][b] = bound_repair[t] && (bound_left[t][b] < bank_count[b][t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (select_take[t] && bound_below[t] != '0) begin
          dsc_chk_event("repair-bank-bound", int'(bound_below[t]));
        end
      end
    end
  end

`ifndef DSC_LITE
  // ===========================================================================
  // Repair bound
  // ===========================================================================

  // A single trace-exit mispredict with a held checkpoint, whose correct-path
  // request is taken in cycle 0 and hits in cycle 1, has its bundle in R1 by
  // cycle 2. A trap in cycle 1 or a second mispredict of the thread before
  // cycle 2 starts another recovery and leaves the event unchecked.
  localparam int LatencyLimit = 63;

  logic                          pair_taken;
  logic    [NumThreads-1:0]      bundle_of;
  logic    [NumThreads-1:0]      request_taken;
  logic    [NumThreads-1:0]      hit_shown;
  logic    [NumThreads-1:0]      repair_start;
  logic    [NumThreads-1:0]      repair_first;
  logic    [NumThreads-1:0]      repair_hit;
  logic    [NumThreads-1:0]      repair_due;
  logic    [NumThreads-1:0]      repair_pair;
  logic    [NumThreads-1:0][3:0] other_history;
  logic    [NumThreads-1:0]      first_short;
  logic                          r1_last_valid;
  thread_t                       r1_last_thread;

  assign pair_taken = &mispredict_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_last_valid  <= 1'b0;
      r1_last_thread <= '0;
    end else begin
      r1_last_valid  <= bundle_valid;
      r1_last_thread <= bundle_thread;
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_repair
    assign bundle_of[t] = bundle_valid && (bundle_thread == thread_t'(t));
    assign request_taken[t] = treq_valid && (treq_thread == thread_t'(t)) && treq_ready[t];
    assign hit_shown[t] = tresp_valid && (tresp_thread == thread_t'(t)) && tresp_hit;
    assign repair_start[t] = mispredict_taken[t] && res[t].ckpt.valid && request_taken[t];

    // The thread's line is queued, neither held nor eligible, and its first
    // uop is not covered
    assign first_short[t] = select_line[t] && !rename_hold[t] && !select_eligible[t]
        && !select_fits_first[t];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        repair_first[t] <= 1'b0;
        repair_due[t] <= 1'b0;
        repair_pair[t] <= 1'b0;
        other_history[t] <= '0;
      end else begin
        repair_first[t] <= repair_start[t];
        repair_due[t]   <= repair_hit[t];
        if (repair_start[t]) repair_pair[t] <= pair_taken;
        other_history[t] <= {other_history[t][2:0], mispredict_taken[NumThreads-1-t]};
      end
    end

    assign repair_hit[t] = repair_first[t] && hit_shown[t] && !flush_all[t] && !mispredict_shown[t];

    // R1 must take the bundle in cycle 1 or 2. Only a first uop that finds no
    // room in cycle 1 may be late, and a_repair_room judges that case.
    a_repair_bound :
    assert property (repair_hit[t] && !repair_pair[t] && !first_short[t] |-> ##[0:1] bundle_of[t])
    else
      $error(
          "thread %0d: no bundle in R1 by cycle 2 of its repair, its first uop covered in cycle 1; R1 in cycles 1 and 2 held %s%0d and %s%0d; other thread's mispredicts in cycles -2 to 1: %b",
          t, r1_last_valid ? "thread " : "none ", r1_last_thread,
          bundle_valid ? "thread " : "none ", bundle_thread, other_history[t]);

    // The thread served first keeps cycle 2 when both threads resolve together
    a_repair_bound_first :
    assert property (repair_hit[t] && repair_pair[t] && !first_short[t] |-> ##[0:1] bundle_of[t])
    else $error("thread %0d: no bundle in R1 by cycle 2 of a repair of both threads", t);

    always_ff @(posedge clk) begin
      if (rst_n && repair_due[t]) begin
        if (repair_pair[t]) dsc_chk_event("repair-bound-first-of-two", t);
        else dsc_chk_event("repair-bound", t);
      end
    end
  end

  // ===========================================================================
  // Second thread of a pair
  // ===========================================================================

  // Of two mispredicts accepted in one cycle, the thread whose request waits
  // has it taken in cycle 1 and its hit shown in cycle 2, and its bundle is in
  // R1 by cycle 3. One lookup port and one bundle a cycle into R1 give that
  // cycle.
  logic [NumThreads-1:0] second_start;
  logic [NumThreads-1:0] second_wait;
  logic [NumThreads-1:0] second_first;
  logic [NumThreads-1:0] second_hit;
  logic [NumThreads-1:0] second_due;

  for (genvar t = 0; t < NumThreads; t++) begin : g_second
    assign second_start[t] = pair_taken && res[t].ckpt.valid && !request_taken[t];
    assign second_hit[t] = second_first[t] && hit_shown[t] && !flush_all[t] && !mispredict_shown[t];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        second_wait[t]  <= 1'b0;
        second_first[t] <= 1'b0;
        second_due[t]   <= 1'b0;
      end else begin
        second_wait[t]  <= second_start[t];
        second_first[t] <= second_wait[t] && request_taken[t] && !flush_all[t]
            && !mispredict_shown[t];
        second_due[t]   <= second_hit[t];
      end
    end

    a_repair_bound_second :
    assert property (second_hit[t] && !first_short[t] |-> ##[0:1] bundle_of[t])
    else $error("thread %0d: no bundle in R1 by cycle 3 as the second thread of a pair", t);

    always_ff @(posedge clk) begin
      if (rst_n && second_due[t]) dsc_chk_event("repair-bound-second-of-two", t);
    end
  end

  // ===========================================================================
  // Causes of a repair-bound miss
  // ===========================================================================

  // A checked repair is judged in its select cycle, which is cycle 1 for a
  // single repair and for the thread served first in a pair and cycle 2 for
  // the thread served second. R1 must take the bundle by the cycle after. A
  // first uop short in the select cycle meets a back-end stall of the thread's
  // older uops only when those uops alone leave it no room. ROB rows are judged
  // from the checker's own record: the rows that hold the thread's uncommitted
  // uops up to and including the branch, plus the one new row of the first uop
  // behind the closed tail row, above the thread's ROB cap (rob-cap). The other
  // checks keep the looser rule that one of them stays short in the select
  // cycle and in the two cycles after, when the squash and the return of the
  // squashed rows are over (stall). Every other miss fails a_repair_room. Each
  // miss is counted once by its cause, with the mask of the checks that failed
  // in the select cycle as value: bit 0 integer tags, 1 FP tags, 2 bank 0,
  // 3 bank 1, 4 banks 0 and 1 together, 5 bank 2, 6 bank 3, 7 load credits,
  // 8 store credits, 9 ROB rows, 10 scheduler cap. A rob-cap stall has 64
  // times the cap plus the older rows as value, and the cycle in which its
  // first uop is covered (4 for later) is counted apart.
  typedef enum logic [1:0] {
    KindSingle,
    KindFirst,
    KindSecond
  } check_kind_e;

  logic        [NumThreads-1:0]                   check_hit;
  check_kind_e [NumThreads-1:0]                   check_kind;
  logic        [NumThreads-1:0]                   check_due;
  check_kind_e [NumThreads-1:0]                   due_kind;
  logic        [NumThreads-1:0]                   view_hold;
  logic        [NumThreads-1:0]                   view_line;
  logic        [NumThreads-1:0]                   view_eligible;
  logic        [NumThreads-1:0]                   view_fits;
  logic        [NumThreads-1:0]                   view_first_short;
  logic        [NumThreads-1:0][SelectChecks-1:0] view_short;
  logic        [NumThreads-1:0]                   view_other_hold;
  logic        [NumThreads-1:0]                   bundle_early;
  logic        [NumThreads-1:0]                   check_missed;
  logic        [NumThreads-1:0]                   room_missed;
  logic        [NumThreads-1:0]                   short_late;
  check_kind_e [NumThreads-1:0]                   short_late_kind;
  logic        [NumThreads-1:0][    IntBanks-1:0] bound_below_q;
  logic        [NumThreads-1:0][SelectChecks-1:0] short_late_mask;
  logic        [NumThreads-1:0]                   short_late_other;
  logic        [NumThreads-1:0]                   other_short;
  logic        [NumThreads-1:0]                   view_other_short;
  logic        [NumThreads-1:0]                   cap_stall;
  logic        [NumThreads-1:0]                   cap_late;
  logic        [NumThreads-1:0][ RobRowWidth-1:0] view_older_rows;
  logic        [NumThreads-1:0][ RobRowWidth-1:0] view_cap;
  logic        [NumThreads-1:0][ RobRowWidth-1:0] view_all_rows;
  age_t        [NumThreads-1:0]                   branch_age;

  localparam int RobCheck = 9;
  localparam int FirstRows = 1;
  localparam logic [SelectChecks-1:0] OtherChecks = ~(SelectChecks'(1) << RobCheck);

  // ROB cap as written at the ports, as the engine takes it
  logic [NumThreads-1:0][RobRowWidth-1:0] cap_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      cap_q <= {NumThreads{RobRowWidth'(RobCapReset)}};
    end else if (psel && penable && pwrite) begin
      if (paddr == ApbAddrWidth'(RegRobCap0)) cap_q[0] <= pwdata;
      if (paddr == ApbAddrWidth'(RegRobCap1)) cap_q[1] <= pwdata;
    end
  end

  function automatic int cap_taken(int cap);
    if (cap < RobCapFloor) return RobCapFloor;
    if (cap > RobCapCeiling) return RobCapCeiling;
    return cap;
  endfunction

  // Uncommitted uops by ROB id, set at dispatch and cleared by commit and flush
  logic    [RobEntries-1:0] rob_live;
  thread_t [RobEntries-1:0] rob_thread;
  age_t    [RobEntries-1:0] rob_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_live <= '0;
    end else begin
      for (int e = 0; e < RobEntries; e++) begin
        if (flush_all[rob_thread[e]] || (flush_valid[rob_thread[e]]
            && age_at_or_younger(rob_age[e], flush_age[rob_thread[e]]))) begin
          rob_live[e] <= 1'b0;
        end
      end
      for (int l = 0; l < CommitWidth; l++) begin
        if (commit_valid[l]) rob_live[commit[l].rob_id] <= 1'b0;
      end
      for (int i = 0; i < BundleWidth; i++) begin
        if (dispatch_valid[i]) begin
          rob_live[dispatch[i].payload.rob_id]   <= 1'b1;
          rob_thread[dispatch[i].payload.rob_id] <= dispatch[i].payload.thread;
          rob_age[dispatch[i].payload.rob_id]    <= dispatch[i].payload.age;
        end
      end
    end
  end

  // Rows that hold the thread's uncommitted uops up to and including the
  // branch, or all of its uncommitted uops
  function automatic int older_rows(thread_t t, age_t branch, logic all);
    logic [RobRows-1:0] held;
    held = '0;
    for (int e = 0; e < RobEntries; e++) begin
      if (rob_live[e] && rob_thread[e] == t && (all || !age_younger(rob_age[e], branch))) begin
        held[e/RobCols] = 1'b1;
      end
    end
    return $countones(held);
  endfunction

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumThreads; t++) begin
      if (mispredict_taken[t]) branch_age[t] <= res[t].age;
      if (check_hit[t]) begin
        view_older_rows[t] <= RobRowWidth'(older_rows(thread_t'(t), branch_age[t], 1'b0));
        view_all_rows[t] <= RobRowWidth'(older_rows(thread_t'(t), branch_age[t], 1'b1));
        view_cap[t] <= RobRowWidth'(cap_taken(int'(cap_q[t])));
      end
    end
  end

  function automatic string miss_event(check_kind_e kind, string cause);
    unique case (kind)
      KindFirst:  return {"pair-first-miss-", cause};
      KindSecond: return {"pair-second-miss-", cause};
      default:    return {"repair-miss-", cause};
    endcase
  endfunction

  for (genvar t = 0; t < NumThreads; t++) begin : g_check
    assign check_hit[t] = repair_hit[t] || second_hit[t];
    assign check_kind[t] = second_hit[t] ? KindSecond : repair_pair[t] ? KindFirst : KindSingle;
    assign check_missed[t] = check_due[t] && !bundle_of[t] && !bundle_early[t];
    assign room_missed[t] = check_missed[t] && view_first_short[t];
    assign cap_stall[t] = int'(view_older_rows[t]) + FirstRows > int'(view_cap[t]);
    assign other_short[t] = !select_fits_first[t] && (~select_room_first[t] & OtherChecks) != '0;
    assign view_other_short[t] = (view_short[t] & OtherChecks) != '0;

    // A first uop short in the select cycle meets its thread's ROB cap with
    // the older rows alone, or another check stays short for two more cycles
    a_repair_room :
    assert property (room_missed[t] && !cap_stall[t] |-> view_other_short[t] && other_short[t] ##1 other_short[t])
    else
      $error(
          "thread %0d: first uop of a %0s repair not covered in its select cycle (checks short %b) but not stalled by its older uops (%0d older rows of %0d, cap %0d), held back by its wrong path",
          t, due_kind[t] == KindSecond ? "second-of-pair" : due_kind[t] == KindFirst ? "first-of-pair" : "single",
          view_short[t], view_older_rows[t], view_all_rows[t], view_cap[t]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_due <= '0;
      due_kind  <= '{default: KindSingle};
    end else begin
      check_due <= check_hit;
      due_kind  <= check_kind;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumThreads; t++) begin
      view_hold[t]        <= rename_hold[t];
      view_other_hold[t]  <= rename_hold[NumThreads-1-t];
      view_line[t]        <= select_line[t];
      view_eligible[t]    <= select_eligible[t];
      view_fits[t]        <= select_fits_first[t];
      view_first_short[t] <= first_short[t];
      view_short[t]       <= ~select_room_first[t];
      bundle_early[t]     <= bundle_of[t];
      bound_below_q[t]    <= bound_below[t];
    end
  end

  // A checked single repair whose thread holds more than its share of banks
  // 0 and 1 in cycle 1, before the squash
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (repair_hit[t] && !repair_pair[t] && int'(bank_held[0][t]) > BankShare
            && int'(bank_held[1][t]) > BankShare) begin
          dsc_chk_event("repair-banks-full", t);
        end
      end
    end
  end

  // A checked single repair whose thread has no room left in bank 0 or bank 1
  // in cycle 1 by the entries held, while the entries that survive the squash
  // leave room there, so its wrong path closes the bank (value: mask of those
  // banks), and apart when it closes both. The entries held in both banks are
  // counted beside it (value: 32 times those of bank 0 plus those of bank 1).
  function automatic int bank_room(int own, int other);
    int room;
    room = BankEntries - own - ((other > BankShare) ? other : BankShare);
    if (room < BankShare - own) room = BankShare - own;
    return (room > 0) ? room : 0;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        logic [IntBanks-1:0] closed;
        closed = '0;
        for (int b = 0; b < IntBanks; b++) begin
          int held;
          int left;
          int other;
          held = int'(bank_held[b][t]);
          left = int'(bound_left[t][b]) < held ? int'(bound_left[t][b]) : held;
          other = int'(bank_held[b][NumThreads-1-t]);
          closed[b] = bank_room(held, other) == 0 && bank_room(left, other) > 0;
        end
        if (repair_hit[t] && !repair_pair[t]) begin
          dsc_chk_event("repair-banks-held", 32 * int'(bank_held[0][t]) + int'(bank_held[1][t]));
          if (bound_repair[t] && closed != '0) dsc_chk_event("repair-bank-closed", int'(closed));
          if (bound_repair[t] && closed == '1) dsc_chk_event("repair-share-full", t);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_late <= '0;
      short_late_kind <= '{default: KindSingle};
      short_late_mask <= '0;
      short_late_other <= '0;
      cap_late <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        short_late[t] <= 1'b0;
        cap_late[t] <= 1'b0;
        if (check_missed[t]) begin
          unique case (due_kind[t])
            KindFirst:  dsc_chk_event("repair-bound-first-missed", t);
            KindSecond: dsc_chk_event("repair-bound-second-missed", t);
            default:    dsc_chk_event("repair-bound-missed", t);
          endcase
          if (view_hold[t]) dsc_chk_event(miss_event(due_kind[t], "walk-hold"), t);
          else if (!view_line[t]) dsc_chk_event(miss_event(due_kind[t], "no-line"), t);
          else if (view_eligible[t]) dsc_chk_event(miss_event(due_kind[t], "other-thread"), t);
          else if (!view_fits[t] && cap_stall[t]) begin
            dsc_chk_event(miss_event(due_kind[t], "rob-cap"), 64 * int'(view_cap[t]) + int'(view_older_rows[t]));
            $display("[%0t] thread %0d: repair stall on the ROB cap, %0d rows of older uops and %0d new row against a cap of %0d (%0d rows of all its uops), checks short %b, first uop covered %0s",
                     $time, t, view_older_rows[t], FirstRows, view_cap[t], view_all_rows[t], view_short[t],
                     select_fits_first[t] ? "in cycle 2" : "neither in the select cycle nor in the next");
            if (select_fits_first[t]) dsc_chk_event("repair-rob-cap-covered", 2);
            else cap_late[t] <= 1'b1;
          end else if (!view_fits[t] && select_fits_first[t])
            dsc_chk_event(miss_event(due_kind[t], "wrong-path"), int'(view_short[t]));
          else if (!view_fits[t]) begin
            short_late[t] <= 1'b1;
            short_late_kind[t] <= due_kind[t];
            short_late_mask[t] <= view_short[t];
            short_late_other[t] <= view_other_short[t] && other_short[t];
          end else dsc_chk_event(miss_event(due_kind[t], "other"), int'(view_other_hold[t]));
          if (due_kind[t] == KindSingle && bound_below_q[t] != '0)
            dsc_chk_event("repair-miss-bank-bound", int'(bound_below_q[t]));
        end
        if (cap_late[t]) dsc_chk_event("repair-rob-cap-covered", select_fits_first[t] ? 3 : 4);
        if (short_late[t]) begin
          if (select_fits_first[t])
            dsc_chk_event(miss_event(short_late_kind[t], "wrong-path"), int'(short_late_mask[t]));
          else if (short_late_other[t] && other_short[t])
            dsc_chk_event(miss_event(short_late_kind[t], "stall"), int'(short_late_mask[t]));
          else dsc_chk_event(miss_event(short_late_kind[t], "rob-rows"), int'(short_late_mask[t]));
        end
      end
    end
  end

  // ===========================================================================
  // Lookup order of a pair
  // ===========================================================================

  // Of two mispredicts accepted in one cycle, thread 0 has the lookup port and
  // thread 1's request ready is low. Each pair is counted by the thread whose
  // request was taken in that cycle (2 for none).
  a_pair_request_order :
  assert property (pair_taken |-> !treq_ready[1])
  else $error("thread 1 request ready in a cycle of mispredicts of both threads");

  always_ff @(posedge clk) begin
    if (rst_n && pair_taken) begin
      if (request_taken[0]) dsc_chk_event("pair-request-order", 0);
      else if (request_taken[1]) dsc_chk_event("pair-request-order", 1);
      else dsc_chk_event("pair-request-order", 2);
    end
  end

  // ===========================================================================
  // Repair latency
  // ===========================================================================

  // Every accepted mispredict with a checkpoint reference is timed from its
  // resolution to the first bundle of its thread in R1. Only those whose first
  // correct-path request hit are recorded, apart for single resolutions and
  // for each thread of a pair.
  typedef enum logic [1:0] {
    TimeIdle,
    TimeRequest,
    TimeResponse,
    TimeBundle
  } time_state_e;

  time_state_e [NumThreads-1:0]      time_state;
  logic        [NumThreads-1:0]      time_pair;
  logic        [NumThreads-1:0][5:0] time_cycles;

  for (genvar t = 0; t < NumThreads; t++) begin : g_latency
    always_ff @(posedge clk) begin
      if (!rst_n || flush_all[t]) begin
        time_state[t]  <= TimeIdle;
        time_pair[t]   <= 1'b0;
        time_cycles[t] <= '0;
      end else if (mispredict_taken[t] && res[t].ckpt.valid) begin
        time_state[t]  <= request_taken[t] ? TimeResponse : TimeRequest;
        time_pair[t]   <= pair_taken;
        time_cycles[t] <= 6'd1;
      end else if (time_state[t] != TimeIdle) begin
        time_cycles[t] <= time_cycles[t] + 6'd1;
        if (time_cycles[t] == 6'(LatencyLimit)) time_state[t] <= TimeIdle;
        else begin
          unique case (time_state[t])
            TimeRequest:  if (request_taken[t]) time_state[t] <= TimeResponse;
            TimeResponse: time_state[t] <= hit_shown[t] ? TimeBundle : TimeIdle;
            TimeBundle:   if (bundle_of[t]) time_state[t] <= TimeIdle;
            default:      time_state[t] <= TimeIdle;
          endcase
        end
        if (time_state[t] == TimeBundle && bundle_of[t]) begin
          if (!time_pair[t]) dsc_chk_event("repair-latency-single", int'(time_cycles[t]));
          else if (t == 0) dsc_chk_event("repair-latency-pair-thread-0", int'(time_cycles[t]));
          else dsc_chk_event("repair-latency-pair-thread-1", int'(time_cycles[t]));
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Back-to-back ALU issue
  // ===========================================================================

  // An ALU uop on I0 to I3 that reads the destination of an ALU uop selected
  // in the cycle before, in the same thread, was woken and selected in one
  // cycle
  logic    [PortI3:PortI0] alu_last;
  thread_t [PortI3:PortI0] alu_last_thread;
  ptag_t   [PortI3:PortI0] alu_last_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_last        <= '0;
      alu_last_thread <= '0;
      alu_last_tag    <= '0;
    end else begin
      for (int p = PortI0; p <= PortI3; p++) begin
        alu_last[p]        <= iss_valid[p] && iss[p].uop.fu == FuAlu && iss[p].dst_tag.valid;
        alu_last_thread[p] <= iss[p].thread;
        alu_last_tag[p]    <= iss[p].dst_tag.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = PortI0; p <= PortI3; p++) begin
        logic chained;
        chained = 1'b0;
        if (iss_valid[p] && iss[p].uop.fu == FuAlu) begin
          for (int i = 0; i < NumSrcs; i++) begin
            for (int q = PortI0; q <= PortI3; q++) begin
              if (iss[p].src_tag[i].valid && alu_last[q] && alu_last_thread[q] == iss[p].thread
                  && alu_last_tag[q] == iss[p].src_tag[i].tag) begin
                chained = 1'b1;
              end
            end
          end
        end
        if (chained) dsc_chk_event("alu-back-to-back", p);
      end
    end
  end

  // ===========================================================================
  // Dispatch and wakeup in the cycle before a cancel
  // ===========================================================================

  // Loads by poison bit, from their select
  logic      [PoisonWidth-1:0] load_known;
  thread_t   [PoisonWidth-1:0] load_thread;
  ptag_ref_t [PoisonWidth-1:0] load_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_known  <= '0;
      load_thread <= '0;
      load_tag    <= '0;
    end else begin
      for (int p = PortLd0; p <= PortLd1; p++) begin
        if (iss_valid[p] && iss[p].load_bit_valid) begin
          load_known[iss[p].load_bit]  <= 1'b1;
          load_thread[iss[p].load_bit] <= iss[p].thread;
          load_tag[iss[p].load_bit]    <= iss[p].dst_tag;
        end
      end
    end
  end

  // LSQ notices and ALU selects of the cycle before
  logic       [BundleWidth-1:0] notice_last;
  lsq_alloc_t [BundleWidth-1:0] notice_last_lane;
  poison_t    [  PortI3:PortI0] alu_last_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_last      <= '0;
      notice_last_lane <= '0;
      alu_last_poison  <= '0;
    end else begin
      notice_last      <= lsq_alloc_valid;
      notice_last_lane <= lsq_alloc;
      for (int p = PortI0; p <= PortI3; p++) alu_last_poison[p] <= iss[p].poison;
    end
  end

  // A memory uop announced in the cycle before its load's cancel is held as a
  // candidate until it issues. It counts as a consumer when it names the
  // load's destination at issue, which the LSQ notice does not carry.
  logic    [Candidates-1:0] cand_valid;
  thread_t [Candidates-1:0] cand_thread;
  rob_id_t [Candidates-1:0] cand_rob_id;
  ptag_t   [Candidates-1:0] cand_tag;
  logic    [           4:0] cand_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid  <= '0;
      cand_thread <= '0;
      cand_rob_id <= '0;
      cand_tag    <= '0;
      cand_next   <= '0;
    end else begin
      logic    [Candidates-1:0] valid;
      thread_t [Candidates-1:0] thread;
      rob_id_t [Candidates-1:0] rob_id;
      ptag_t   [Candidates-1:0] tag;
      logic    [           4:0] next;
      valid  = cand_valid;
      thread = cand_thread;
      rob_id = cand_rob_id;
      tag    = cand_tag;
      next   = cand_next;

      // Flushed candidates leave
      for (int e = 0; e < Candidates; e++) begin
        if (flush_valid[thread[e]]) valid[e] = 1'b0;
      end

      // New candidates from this cycle's cancel
      for (int b = 0; b < PoisonWidth; b++) begin
        if (poison_cancel[b] && load_known[b] && load_tag[b].valid) begin
          for (int i = 0; i < BundleWidth; i++) begin
            if (notice_last[i] && notice_last_lane[i].thread == load_thread[b]
                && !flush_valid[load_thread[b]]) begin
              valid[next]  = 1'b1;
              thread[next] = load_thread[b];
              rob_id[next] = notice_last_lane[i].rob_id;
              tag[next]    = load_tag[b].tag;
              next         = next + 5'd1;
              dsc_chk_event("notice-before-cancel", i);
            end
          end

          // A single-cycle result selected in t+5 wakes its consumers with
          // the load's poison in the cycle before the cancel
          for (int p = PortI0; p <= PortI3; p++) begin
            if (alu_last[p] && alu_last_poison[p][b]) dsc_chk_event("wakeup-before-cancel", p);
          end
        end
      end

      // Candidates that issue
      for (int p = 0; p < NumIssuePorts; p++) begin
        for (int e = 0; e < Candidates; e++) begin
          if (iss_valid[p] && valid[e] && thread[e] == iss[p].thread && rob_id[e] == iss[p].rob_id) begin
            for (int i = 0; i < NumSrcs; i++) begin
              if (valid[e] && iss[p].src_tag[i].valid && iss[p].src_tag[i].tag == tag[e]) begin
                dsc_chk_event("dispatch-before-cancel", p);
                valid[e] = 1'b0;
              end
            end
            valid[e] = 1'b0;
          end
        end
      end

      cand_valid  <= valid;
      cand_thread <= thread;
      cand_rob_id <= rob_id;
      cand_tag    <= tag;
      cand_next   <= next;
    end
  end

  // ===========================================================================
  // Mispredict beside a D-stage bundle
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        logic noticed;
        noticed = 1'b0;
        for (int i = 0; i < BundleWidth; i++) begin
          if (lsq_alloc_valid[i] && lsq_alloc[i].thread == thread_t'(t)) noticed = 1'b1;
        end
        if (mispredict_taken[t] && noticed) dsc_chk_event("mispredict-beside-notice", t);
      end
    end
  end

endmodule

bind dsc_top dsc_top_chk u_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
`ifndef DSC_LITE
    .presetn        (presetn),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata[dsc_pkg::RobRowWidth-1:0]),
    .commit_valid   (commit_valid),
    .commit         (commit),
    .flush_age      (flush_age),
    .dispatch_valid (u_backend.sched_if.valid),
    .dispatch       (u_backend.sched_if.entry),
    .treq_valid     (treq_valid),
    .treq_thread    (treq_thread),
    .treq_ready     (treq_ready),
    .tresp_valid    (tresp_valid),
    .tresp_thread   (tresp_thread),
    .tresp_hit      (tresp_hit),
    .bundle_valid   (bundle_link.valid),
    .bundle_thread  (bundle_link.thread),
    .flush_all      (flush_all),
    .rename_hold    (rename_hold),
    .select_line    (u_tsel.cand_any),
    .select_eligible(u_tsel.eligible),
    .select_fits_first({u_tsel.lanes_fit[1][0], u_tsel.lanes_fit[0][0]}),
    .select_room_first({
      u_tsel.u_reserve.g_check[1].g_size[0].sched_ok,
      u_tsel.u_reserve.g_check[1].g_size[0].rob_ok,
      u_tsel.u_reserve.g_check[1].g_size[0].room,
      u_tsel.u_reserve.g_check[0].g_size[0].sched_ok,
      u_tsel.u_reserve.g_check[0].g_size[0].rob_ok,
      u_tsel.u_reserve.g_check[0].g_size[0].room
    }),
    .bank_held      (u_backend.sched_if.count[1:0]),
`endif
    .iss_valid      (iss_valid),
    .iss            (iss),
    .poison_cancel  (poison_cancel),
    .res_valid      (res_valid),
    .res            (res),
    .lsq_alloc_valid(lsq_alloc_valid),
    .lsq_alloc      (lsq_alloc),
    .flush_valid    (flush_valid),
    .select_take    (u_tsel.take),
    .bound_repair   (u_tsel.u_reserve.repair_q),
    .bound_left     (u_tsel.u_reserve.left_q),
    .bank_count     (u_backend.sched_if.count[1:0])
);
