// =============================================================================
// dsc_formal_rob.sv : proof top of the reorder buffer
// =============================================================================

module dsc_formal_rob
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch, completion and poison are free within the port rules below
    input logic                                           disp_valid,
    input thread_t                                        disp_thread,
    input logic       [ BundleWidth-1:0]                  lane_valid,
    input rob_write_t [ BundleWidth-1:0]                  entry,
    input logic       [             1:0]                  new_row_valid,
    input logic       [             1:0][RobRowWidth-1:0] new_row,
    input logic       [NumCompLanes-1:0]                  comp_valid,
    input complete_t  [NumCompLanes-1:0]                  comp,
    input poison_t                                        clear,
    input poison_t                                        cancel
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  dsc_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n),
      .start()
  );

  // ===========================================================================
  // ROB and its interfaces
  // ===========================================================================

  dsc_rob_if rob_if ();
  dsc_release_if release_if ();
  dsc_flush_if flush_if ();
  dsc_walk_if walk_if ();
  dsc_commit_if commit_if ();
  dsc_resolve_if resolve_if ();
  dsc_poison_if poison_if ();
  dsc_event_if event_if ();

  logic    [CommitWidth-1:0] commit_valid;
  thread_t                   commit_thread;
  commit_t [CommitWidth-1:0] commit;
  logic                      trap_valid;
  trap_t                     trap;
  logic    [ NumThreads-1:0] flush_valid;
  logic    [ NumThreads-1:0] flush_all;
  age_t    [ NumThreads-1:0] flush_age;
  pc_t     [ NumThreads-1:0] flush_pc;

  // The resolution and walk lanes are idle, so no partial flush is shown
  assign rob_if.valid           = disp_valid;
  assign rob_if.thread          = disp_thread;
  assign rob_if.lane_valid      = lane_valid;
  assign rob_if.entry           = entry;
  assign rob_if.new_row_valid   = new_row_valid;
  assign rob_if.new_row         = new_row;
  assign walk_if.start          = 1'b0;
  assign walk_if.thread         = '0;
  assign walk_if.last           = '0;
  assign walk_if.pause          = '0;
  assign resolve_if.valid       = '0;
  assign resolve_if.res         = '0;
  assign resolve_if.early_valid = '0;
  assign resolve_if.early_res   = '0;
  assign poison_if.clear        = clear;
  assign poison_if.cancel       = cancel;

  dsc_rob u_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .dispatch     (rob_if),
      .free_list    (release_if),
      .flush        (flush_if),
      .walk         (walk_if),
      .retire       (commit_if),
      .resolve      (resolve_if),
      .poison       (poison_if),
      .events       (event_if),
      .comp_valid   (comp_valid),
      .comp         (comp),
      .commit_valid (commit_valid),
      .commit_thread(commit_thread),
      .commit       (commit),
      .trap_valid   (trap_valid),
      .trap         (trap),
      .flush_valid  (flush_valid),
      .flush_all    (flush_all),
      .flush_age    (flush_age),
      .flush_pc     (flush_pc)
  );

  // ===========================================================================
  // Dispatch rules
  // ===========================================================================

  // A bundle fills its thread's tail row first and then up to two new rows
  // from the pool, with consecutive ages and contiguous lanes
  typedef logic [RobRowWidth-1:0] row_t;

  logic [NumThreads-1:0]      tail_open_q;
  row_t [NumThreads-1:0]      tail_row_q;
  logic [NumThreads-1:0][2:0] tail_col_q;
  age_t [NumThreads-1:0]      next_age_q;
  logic [   RobRows-1:0]      row_busy_q;

  logic [           2:0]      lanes;
  logic [           2:0]      tail_free;
  logic [           2:0]      spill;
  logic [           1:0]      rows_needed;
  logic                       lanes_ok;
  logic                       ids_ok;
  logic                       rows_ok;

  always_comb begin
    lanes    = '0;
    lanes_ok = 1'b1;
    for (int i = 0; i < BundleWidth; i++) begin
      lanes = lanes + 3'(lane_valid[i]);
      if (i > 0 && lane_valid[i] && !lane_valid[i-1]) begin
        lanes_ok = 1'b0;
      end
    end
    tail_free = tail_open_q[disp_thread] ? 3'd4 - tail_col_q[disp_thread] : 3'd0;
    spill = (lanes > tail_free) ? lanes - tail_free : 3'd0;
    rows_needed = (spill == 3'd0) ? 2'd0 : (spill > 3'd4) ? 2'd2 : 2'd1;
    rows_ok     = new_row_valid == {rows_needed == 2'd2, rows_needed != 2'd0}
        && (!new_row_valid[0] || !row_busy_q[new_row[0]])
        && (!new_row_valid[1] || (!row_busy_q[new_row[1]] && new_row[1] != new_row[0]));
    ids_ok = 1'b1;
    for (int i = 0; i < BundleWidth; i++) begin
      rob_id_t want;
      logic [2:0] over;
      over = 3'(i) - tail_free;
      if (3'(i) < tail_free) begin
        want = {tail_row_q[disp_thread], RobColWidth'(tail_col_q[disp_thread] + 3'(i))};
      end else begin
        want = {new_row[over[2]], RobColWidth'(over[1:0])};
      end
      if (lane_valid[i] && (entry[i].rob_id != want
          || entry[i].age != next_age_q[disp_thread] + age_t'(i))) begin
        ids_ok = 1'b0;
      end
    end
  end

  m_dispatch_shape :
  assume property (@(posedge clk) !rst_n || !disp_valid
      || (lane_valid != '0 && lanes_ok && ids_ok && rows_ok && !flush_valid[disp_thread]));

  m_dispatch_idle :
  assume property (@(posedge clk) disp_valid || new_row_valid == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_open_q <= '0;
      row_busy_q  <= '0;
    end else begin
      row_busy_q <= row_busy_q & ~rob_if.row_release;
      for (int t = 0; t < NumThreads; t++) begin
        if (flush_valid[t] || (tail_open_q[t] && rob_if.row_release[tail_row_q[t]])) begin
          tail_open_q[t] <= 1'b0;
        end
      end
      if (disp_valid) begin
        next_age_q[disp_thread] <= next_age_q[disp_thread] + age_t'(lanes);
        for (int k = 0; k < 2; k++) begin
          if (new_row_valid[k]) begin
            row_busy_q[new_row[k]] <= 1'b1;
          end
        end
        if (rows_needed == 2'd0) begin
          tail_col_q[disp_thread] <= tail_col_q[disp_thread] + lanes;
        end else begin
          tail_open_q[disp_thread] <= 1'b1;
          tail_row_q[disp_thread]  <= new_row[rows_needed-1];
          tail_col_q[disp_thread]  <= (rows_needed == 2'd2) ? spill - 3'd4 : spill;
        end
      end
    end
  end

  // ===========================================================================
  // Completion rules
  // ===========================================================================

  // A completion names a uop of its thread that is held and not yet completed,
  // and two lanes never name one uop
  logic    [RobEntries-1:0] held_q;
  logic    [RobEntries-1:0] done_q;
  thread_t [RobEntries-1:0] owner_q;
  logic                     comp_ok;

  always_comb begin
    comp_ok = 1'b1;
    for (int l = 0; l < NumCompLanes; l++) begin
      if (comp_valid[l] && (!held_q[comp[l].rob_id] || done_q[comp[l].rob_id]
          || owner_q[comp[l].rob_id] != comp[l].thread)) begin
        comp_ok = 1'b0;
      end
      for (int m = 0; m < l; m++) begin
        if (comp_valid[l] && comp_valid[m] && comp[l].rob_id == comp[m].rob_id) begin
          comp_ok = 1'b0;
        end
      end
    end
  end

  m_completion :
  assume property (@(posedge clk) !rst_n || comp_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      done_q <= '0;
    end else begin
      for (int e = 0; e < RobEntries; e++) begin
        if (flush_valid[owner_q[e]]) begin
          held_q[e] <= 1'b0;
        end
      end
      for (int k = 0; k < CommitWidth; k++) begin
        if (commit_valid[k]) begin
          held_q[commit[k].rob_id] <= 1'b0;
        end
      end
      for (int l = 0; l < NumCompLanes; l++) begin
        if (comp_valid[l]) begin
          done_q[comp[l].rob_id] <= 1'b1;
        end
      end
      for (int i = 0; i < BundleWidth; i++) begin
        if (disp_valid && lane_valid[i]) begin
          held_q[entry[i].rob_id]  <= 1'b1;
          done_q[entry[i].rob_id]  <= 1'b0;
          owner_q[entry[i].rob_id] <= disp_thread;
        end
      end
    end
  end

endmodule
