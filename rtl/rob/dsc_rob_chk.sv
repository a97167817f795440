// =============================================================================
// dsc_rob_chk.sv : reorder buffer assertions
// =============================================================================

module dsc_rob_chk
  import dsc_pkg::*;
#(
    parameter int SlotWidth = RobRowWidth,
    parameter int LeftWidth = SlotWidth + RobColWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // Dispatch
    input thread_t                                       disp_thread,
    input logic       [BundleWidth-1:0]                  write_ok,
    input rob_write_t [BundleWidth-1:0]                  disp_entry,
    input logic       [            1:0]                  append_ok,
    input logic       [            1:0][RobRowWidth-1:0] new_row,
    input logic       [    RobRows-1:0]                  row_alloc,
    input logic       [    RobRows-1:0]                  row_owner,

    // Completion, late wakeup and commit
    input logic       [NumCompLanes-1:0]                 stage_ok,
    input logic       [NumCompLanes-1:0][RobIdWidth-1:0] stage_id,
    input logic       [NumLateLanes-1:0]                 late_valid,
    input late_wake_t [NumLateLanes-1:0]                 late,
    input logic       [     RobRows-1:0][   RobCols-1:0] entry_valid,
    input logic       [     RobRows-1:0][   RobCols-1:0] entry_done,
    input logic       [     RobRows-1:0][   RobCols-1:0] entry_late,
    input commit_t    [ CommitWidth-1:0]                 commit,
    input logic    [  NumThreads-1:0]                 ready,
    input logic    [  NumThreads-1:0]                 pause,
    input logic                                       sel_any,
    input thread_t                                    sel_thread,
    input logic    [     RobRows-1:0]                 commit_rows,
    input logic    [ CommitWidth-1:0]                 commit_valid,
    input logic                                       trap_valid,
    input thread_t                                    trap_thread,

    // Occupancy and flush
    input logic [NumThreads-1:0][RobRowWidth-1:0] rows_held,
    input logic [NumThreads-1:0][            7:0] uops_held,
    input logic [NumThreads-1:0]                  flush_valid,
    input logic [NumThreads-1:0]                  flush_all,
    input age_t [NumThreads-1:0]                  flush_age,
    input logic [NumThreads-1:0]                  res_valid,
    input resolve_t [NumThreads-1:0]              res,
    input logic [NumThreads-1:0]                  skip,

    // Row order and the rows that this cycle's flush squashes
    input logic [   RobRows-1:0][SlotWidth-1:0] row_slot,
    input logic [NumThreads-1:0][SlotWidth-1:0] list_head,
    input logic [   RobRows-1:0]                flush_rows,

    // Row lists and the head rows registered beside them
    input logic [NumThreads-1:0][2**SlotWidth-1:0][RobRowWidth-1:0] list_row,
    input logic [NumThreads-1:0][             2:0][RobRowWidth-1:0] head_row,

    // Walk read-out
    input logic                    walk_start,
    input thread_t                 walk_thread,
    input logic    [LeftWidth-1:0] walk_left,
    input logic                    walk_done,
    input logic    [WalkWidth-1:0] walk_lane_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  for (genvar i = 0; i < BundleWidth; i++) begin : g_write
    logic [RobRowWidth-1:0] row;
    assign row = disp_entry[i].rob_id[RobIdWidth-1:RobColWidth];

    // An entry is written only into a row its thread holds or takes now
    a_write_row :
    assert property (write_ok[i] |-> (row_alloc[row] && row_owner[row] == disp_thread)
        || (append_ok[0] && new_row[0] == row) || (append_ok[1] && new_row[1] == row));

    // A row leaving the list this cycle takes no write
    a_write_not_released :
    assert property (write_ok[i] |-> !commit_rows[row]);
  end

  for (genvar k = 0; k < 2; k++) begin : g_append
    a_append_free :
    assert property (append_ok[k] |-> !row_alloc[new_row[k]]);
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  // Every uop completes once
  for (genvar l = 0; l < NumCompLanes; l++) begin : g_comp
    logic [RobRowWidth-1:0] row;
    logic [RobColWidth-1:0] col;
    assign row = stage_id[l][RobIdWidth-1:RobColWidth];
    assign col = stage_id[l][RobColWidth-1:0];

    a_complete_once :
    assert property (stage_ok[l] |-> entry_valid[row][col] && !entry_done[row][col]
        && !entry_late[row][col]);
  end

  // ===========================================================================
  // Late results
  // ===========================================================================

  // A register writer that completed on a late or LSQ lane commits only after
  // its late wakeup, matched here by the thread and age of its dispatch
  logic    [RobEntries-1:0] writes_q;
  logic    [RobEntries-1:0] late_q;
  logic    [RobEntries-1:0] woken_q;
  thread_t [RobEntries-1:0] thread_q;
  age_t    [RobEntries-1:0] age_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < RobEntries; e++) begin
      for (int k = 0; k < NumLateLanes; k++) begin
        if (late_valid[k] && entry_valid[e/RobCols][e%RobCols] && late[k].thread == thread_q[e]
            && late[k].age == age_q[e]) begin
          woken_q[e] <= 1'b1;
        end
      end
    end
    for (int l = NumIssuePorts; l < NumCompLanes; l++) begin
      if (stage_ok[l]) begin
        late_q[stage_id[l]] <= 1'b1;
      end
    end
    for (int i = 0; i < BundleWidth; i++) begin
      if (write_ok[i]) begin
        writes_q[disp_entry[i].rob_id] <= disp_entry[i].dst_tag.valid;
        late_q[disp_entry[i].rob_id]   <= 1'b0;
        woken_q[disp_entry[i].rob_id]  <= 1'b0;
        thread_q[disp_entry[i].rob_id] <= disp_thread;
        age_q[disp_entry[i].rob_id]    <= disp_entry[i].age;
      end
    end
  end

  for (genvar k = 0; k < CommitWidth; k++) begin : g_late_commit
    a_late_woken :
    assert property (commit_valid[k] && writes_q[commit[k].rob_id] && late_q[commit[k].rob_id]
        |-> woken_q[commit[k].rob_id]);
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  // Lanes fill from lane 0 without gaps
  a_commit_prefix :
  assert property ((commit_valid & (commit_valid + 1'b1)) == '0);

  a_commit_rows_held :
  assert property ((commit_rows & ~row_alloc) == '0);

  // A ready thread commits within two cycles, as alternation allows
  for (genvar t = 0; t < NumThreads; t++) begin : g_live
    a_ready_served :
    assert property (ready[t] && !(sel_any && sel_thread == thread_t'(t))
        |=> (sel_any && sel_thread == thread_t'(t)) || !ready[t] || pause[t]);

    // A trap comes with the full flush of its thread
    a_trap_flush :
    assert property (trap_valid && trap_thread == thread_t'(t) |-> flush_valid[t]);

    a_flush_empties :
    assert property (flush_valid[t] && flush_all[t] |=> rows_held[t] == '0 && uops_held[t] == '0);

    // A partial flush keeps the branch, so the thread still holds a row
    a_partial_keeps :
    assert property (flush_valid[t] && !flush_all[t] |=> rows_held[t] != '0 || $past(sel_any));

    // Rows hold the uops. Dead columns of cut rows add to the stranded
    // entries until the head passes them
    a_rows_cover_uops :
    assert property ({2'b00, rows_held[t]} << 2 >= {2'b00, uops_held[t]});

    a_skip_no_commit :
    assert property (skip[t] |-> !(sel_any && sel_thread == thread_t'(t)));

    c_partial :
    cover property (flush_valid[t] && !flush_all[t]);

    c_skip :
    cover property (skip[t]);
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  // A walk of n entries gives its last group ceil(n/6) + 1 cycles after its
  // start while commit stays paused. A new start or a lost pause ends it
  // earlier.
  logic [5:0] walk_budget;
  logic       walk_counting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_counting <= 1'b0;
      walk_budget   <= '0;
    end else if (walk_start) begin
      walk_counting <= 1'b1;
      walk_budget   <= 6'((int'(walk_left) + 2 * WalkWidth - 1) / WalkWidth);
    end else if (walk_counting) begin
      walk_budget <= walk_budget - 6'd1;
      if (walk_done || !pause[walk_thread]) begin
        walk_counting <= 1'b0;
      end
    end
  end

  a_walk_bound :
  assert property (walk_counting && pause[walk_thread] && !walk_start |->
                   (walk_budget != 6'd1) || walk_done);

  a_walk_in_bound :
  assert property (walk_counting && walk_done |-> walk_budget == 6'd1);

  a_walk_lanes :
  assert property (walk_lane_valid != '0 |-> walk_counting);

  a_walk_paused :
  assert property (walk_counting && pause[walk_thread] |-> !(sel_any && sel_thread == walk_thread));

  // A registered mispredict shows its partial flush in its own cycle, unless
  // a full flush of the thread wins
  for (genvar t = 0; t < NumThreads; t++) begin : g_cut
    a_cut_same_cycle :
    assert property (res_valid[t] && res[t].mispredict |->
                     flush_valid[t] && (flush_all[t] || flush_age[t] == res[t].age + age_t'(1)));

    a_cut_from_register :
    assert property (flush_valid[t] && !flush_all[t] |-> res_valid[t] && res[t].mispredict);
  end

  // The rows squashed by a partial flush are those after the branch's row in
  // the owner's list, ordered from this cycle's head. The ROB takes them from
  // terms registered in cycle 0, so this is formed again from the register.
  for (genvar r = 0; r < RobRows; r++) begin : g_cut_rows
    logic [SlotWidth-1:0] distance;
    logic [SlotWidth-1:0] cut_distance;
    assign distance = row_slot[r] - list_head[row_owner[r]];
    assign cut_distance = row_slot[res[row_owner[r]].rob_id[RobIdWidth-1:RobColWidth]]
        - list_head[row_owner[r]];

    a_cut_rows :
    assert property (row_alloc[r] && flush_valid[row_owner[r]] && !flush_all[row_owner[r]] |->
                     flush_rows[r] == (distance > cut_distance));
  end

  // A row appended in the lane's cycle 0 is marked without a compare
  logic [RobRows-1:0] appended_q;
  logic [RobRows-1:0] cut_appended;

  always_ff @(posedge clk) begin
    appended_q <= '0;
    for (int k = 0; k < 2; k++) begin
      if (append_ok[k]) appended_q[new_row[k]] <= 1'b1;
    end
  end

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      cut_appended[r] = appended_q[r] && flush_rows[r] && !flush_all[row_owner[r]];
    end
  end

  c_cut_appended :
  cover property (cut_appended != '0);

  // The commit window reads its rows from registers loaded a cycle ahead
  for (genvar t = 0; t < NumThreads; t++) begin : g_head
    for (genvar k = 0; k < 3; k++) begin : g_row
      a_head_row :
      assert property (head_row[t][k] == list_row[t][list_head[t]+SlotWidth'(k)]);
    end
  end

  a_rows_bound :
  assert property (rows_held[0] + rows_held[1] <= RobRowWidth'(RobRows));

endmodule

bind dsc_rob dsc_rob_chk #(
    .SlotWidth(SlotWidth)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .disp_thread    (dispatch.thread),
    .write_ok       (write_ok),
    .disp_entry     (dispatch.entry),
    .append_ok      (append_ok),
    .new_row        (dispatch.new_row),
    .row_alloc      (row_alloc_q),
    .row_owner      (row_owner_q),
    .stage_ok       (stage_ok),
    .stage_id       (stage_rob_id),
    .late_valid     (late_valid),
    .late           (late),
    .entry_valid    (entry_valid),
    .entry_done     (entry_done),
    .entry_late     (entry_late),
    .commit         (commit),
    .ready          (ready),
    .pause          (walk.pause),
    .sel_any        (sel_any),
    .sel_thread     (sel_thread),
    .commit_rows    (commit_rows),
    .commit_valid   (commit_valid),
    .trap_valid     (trap_valid),
    .trap_thread    (trap.thread),
    .rows_held      (dispatch.rows_held),
    .uops_held      (dispatch.uops_held),
    .flush_valid    (flush_valid),
    .flush_all      (flush_all),
    .flush_age      (flush_age),
    .res_valid      (resolve.valid),
    .res            (resolve.res),
    .skip           (skip),
    .row_slot       (row_slot),
    .list_head      (list_head),
    .flush_rows     (flush_rows),
    .list_row       (list_row),
    .head_row       (head_row),
    .walk_start     (walk.start),
    .walk_thread    (u_walk.thread_q),
    .walk_left      (u_walk.start_left),
    .walk_done      (walk.done),
    .walk_lane_valid(walk.lane_valid)
);
