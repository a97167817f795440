// =============================================================================
// dsc_rob_chk.sv : reorder buffer assertions
// =============================================================================

module dsc_rob_chk
  import dsc_pkg::*;
(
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

    // Completion and commit
    input logic    [NumCompLanes-1:0]                 stage_ok,
    input logic    [NumCompLanes-1:0][RobIdWidth-1:0] stage_id,
    input logic    [     RobRows-1:0][   RobCols-1:0] entry_valid,
    input logic    [     RobRows-1:0][   RobCols-1:0] entry_done,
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
    input logic [NumThreads-1:0]                  flush_all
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
    assert property (stage_ok[l] |-> entry_valid[row][col] && !entry_done[row][col]);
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
    assert property (flush_valid[t] |=> rows_held[t] == '0 && uops_held[t] == '0);

    // A thread strands at most a partly committed head row and a partly
    // filled tail row
    a_stranded :
    assert property (({2'b00, rows_held[t]} << 2) - {2'b00, uops_held[t]} <= 10'd6);
  end

  a_flush_all :
  assert property ((flush_valid & ~flush_all) == '0);

  a_rows_bound :
  assert property (rows_held[0] + rows_held[1] <= RobRowWidth'(RobRows));

endmodule

bind dsc_rob dsc_rob_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .disp_thread (dispatch.thread),
    .write_ok    (write_ok),
    .disp_entry  (dispatch.entry),
    .append_ok   (append_ok),
    .new_row     (dispatch.new_row),
    .row_alloc   (row_alloc_q),
    .row_owner   (row_owner_q),
    .stage_ok    (stage_ok),
    .stage_id    (stage_rob_id),
    .entry_valid (entry_valid),
    .entry_done  (entry_done),
    .ready       (ready),
    .pause       (walk.pause),
    .sel_any     (sel_any),
    .sel_thread  (sel_thread),
    .commit_rows (commit_rows),
    .commit_valid(commit_valid),
    .trap_valid  (trap_valid),
    .trap_thread (trap.thread),
    .rows_held   (dispatch.rows_held),
    .uops_held   (dispatch.uops_held),
    .flush_valid (flush_valid),
    .flush_all   (flush_all)
);
