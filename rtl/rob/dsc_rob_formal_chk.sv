// =============================================================================
// dsc_rob_formal_chk.sv : commit once, in order, never squashed
// =============================================================================

// The proof reads a clocked assertion of one expression only, so under FORMAL
// an implication is written out as its Boolean equivalent
`ifdef FORMAL
`define DSC_ROB_ASSERT(name, ante, cons) \
  name : assert property (@(posedge clk) !rst_n || !(ante) || (cons));
`else
`define DSC_ROB_ASSERT(name, ante, cons) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (ante) |-> (cons));
`endif

module dsc_rob_formal_chk
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries written at dispatch
    input thread_t                      disp_thread,
    input logic       [BundleWidth-1:0] write_ok,
    input rob_write_t [BundleWidth-1:0] disp_entry,

    // Commit and flush
    input logic    [CommitWidth-1:0] commit_valid,
    input thread_t                   commit_thread,
    input commit_t [CommitWidth-1:0] commit,
    input logic    [ NumThreads-1:0] flush_valid,
    input logic    [ NumThreads-1:0] flush_all,
    input age_t    [ NumThreads-1:0] flush_age
);

  // ===========================================================================
  // Uops in flight
  // ===========================================================================

  // Each ROB id holds a uop from its write to its commit or squash, with the
  // thread and age it was written with
  logic    [RobEntries-1:0] live_q;
  thread_t [RobEntries-1:0] thread_q;
  age_t    [RobEntries-1:0] age_q;
  logic    [RobEntries-1:0] squashed;
  logic    [RobEntries-1:0] committed;

  // A full flush comes in the cycle of a trap or a serializing commit, and the
  // uops committed in that cycle leave by commit. A partial flush cuts the uops
  // of its age and younger.
  logic [RobEntries-1:0] cut;

  always_comb begin
    for (int e = 0; e < RobEntries; e++) begin
      committed[e] = 1'b0;
      for (int k = 0; k < CommitWidth; k++) begin
        if (commit_valid[k] && commit[k].rob_id == rob_id_t'(e)) begin
          committed[e] = 1'b1;
        end
      end
      cut[e] = live_q[e] && flush_valid[thread_q[e]] && !flush_all[thread_q[e]] &&
          !age_younger(flush_age[thread_q[e]], age_q[e]);
      squashed[e] = cut[e] || (live_q[e] && flush_valid[thread_q[e]] && flush_all[thread_q[e]]
          && !committed[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= live_q & ~squashed & ~committed;
      for (int i = 0; i < BundleWidth; i++) begin
        if (write_ok[i]) begin
          live_q[disp_entry[i].rob_id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BundleWidth; i++) begin
      if (write_ok[i]) begin
        thread_q[disp_entry[i].rob_id] <= disp_thread;
        age_q[disp_entry[i].rob_id]    <= disp_entry[i].age;
      end
    end
  end

  // ===========================================================================
  // Commit lanes
  // ===========================================================================

  // A lane commits a live uop of the committing thread, and no live uop of that
  // thread is older unless a lower lane commits it in the same cycle
  logic [CommitWidth-1:0] lane_live;
  logic [CommitWidth-1:0] lane_oldest;
  logic [CommitWidth-1:0] lane_after;

  always_comb begin
    for (int k = 0; k < CommitWidth; k++) begin
      rob_id_t id;
      id             = commit[k].rob_id;
      lane_live[k]   = live_q[id] && thread_q[id] == commit_thread;
      lane_oldest[k] = 1'b1;
      lane_after[k]  = k == 0 || age_younger(age_q[id], age_q[commit[k-1].rob_id]);
      for (int e = 0; e < RobEntries; e++) begin
        logic earlier_lane;
        earlier_lane = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (commit_valid[j] && commit[j].rob_id == rob_id_t'(e)) begin
            earlier_lane = 1'b1;
          end
        end
        if (live_q[e] && thread_q[e] == commit_thread && age_younger(
                age_q[id], age_q[e]
            ) && !earlier_lane) begin
          lane_oldest[k] = 1'b0;
        end
      end
    end
  end

  for (genvar k = 0; k < CommitWidth; k++) begin : g_lane
    `DSC_ROB_ASSERT(a_commit_live, commit_valid[k], lane_live[k])
    `DSC_ROB_ASSERT(a_commit_oldest, commit_valid[k], lane_oldest[k])
    `DSC_ROB_ASSERT(a_commit_order, commit_valid[k], lane_after[k])
  end

  // A uop is never committed in the cycle of a partial flush that cuts it
  `DSC_ROB_ASSERT(a_commit_uncut, 1'b1, (committed & cut) == '0)

  // Dispatch never writes over a live uop
  for (genvar i = 0; i < BundleWidth; i++) begin : g_write
    `DSC_ROB_ASSERT(a_write_free, write_ok[i],
                    !live_q[disp_entry[i].rob_id]
                    || squashed[disp_entry[i].rob_id] || committed[disp_entry[i].rob_id])
  end

endmodule

`undef DSC_ROB_ASSERT

bind dsc_rob dsc_rob_formal_chk u_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .disp_thread  (dispatch.thread),
    .write_ok     (write_ok),
    .disp_entry   (dispatch.entry),
    .commit_valid (commit_valid),
    .commit_thread(commit_thread),
    .commit       (commit),
    .flush_valid  (flush_valid),
    .flush_all    (flush_all),
    .flush_age    (flush_age)
);
