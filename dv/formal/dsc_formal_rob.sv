// =============================================================================
// dsc_formal_rob.sv : proof top of the reorder buffer
// =============================================================================

module dsc_formal_rob
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch, completion, late wakeup and poison are free within the port
    // rules below
    input logic                                           disp_valid,
    input thread_t                                        disp_thread,
    input logic       [ BundleWidth-1:0]                  lane_valid,
    input rob_write_t [ BundleWidth-1:0]                  entry,
    input logic       [             1:0]                  new_row_valid,
    input logic       [             1:0][RobRowWidth-1:0] new_row,
    input logic       [NumCompLanes-1:0]                  comp_valid,
    input complete_t  [NumCompLanes-1:0]                  comp,
    input logic       [NumLateLanes-1:0]                  wake_pick,
    input rob_id_t    [NumLateLanes-1:0]                  wake_id,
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

  logic       [NumLateLanes-1:0] late_valid;
  late_wake_t [NumLateLanes-1:0] late;
  logic       [ CommitWidth-1:0] commit_valid;
  thread_t                       commit_thread;
  commit_t    [ CommitWidth-1:0] commit;
  logic                          trap_valid;
  trap_t                         trap;
  logic       [  NumThreads-1:0] flush_valid;
  logic       [  NumThreads-1:0] flush_all;
  age_t       [  NumThreads-1:0] flush_age;
  pc_t        [  NumThreads-1:0] flush_pc;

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
      .late_valid   (late_valid),
      .late         (late),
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

  // A thread holds no more rows than its ROB cap, which is never below 3. The
  // reduced pool of 4 rows takes that floor, so a thread's 2-bit row count
  // never wraps.
  localparam int CapRows = RobRows - 1;

  logic cap_ok;

  assign cap_ok = 3'(rob_if.rows_held[disp_thread]) + 3'(rows_needed) <= 3'(CapRows);

  m_dispatch_shape :
  assume property (@(posedge clk) !rst_n || !disp_valid
      || (lane_valid != '0 && lanes_ok && ids_ok && rows_ok && cap_ok
          && !flush_valid[disp_thread]));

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

  // ===========================================================================
  // Late wakeup rules
  // ===========================================================================

  // A late wakeup names a held register writer of its thread, with the age
  // and tag it was written with, that has had none since its write. It comes
  // in either order with the completion, and two lanes never name one uop.
  age_t      [RobEntries-1:0] age_q;
  ptag_ref_t [RobEntries-1:0] dst_q;
  logic      [RobEntries-1:0] woken_q;
  logic                       wake_ok;

  always_comb begin
    wake_ok = 1'b1;
    for (int k = 0; k < NumLateLanes; k++) begin
      late_valid[k] = wake_pick[k];
      late[k]       = '{thread: owner_q[wake_id[k]], tag: dst_q[wake_id[k]].tag, age: age_q[wake_id[k]]};
      if (wake_pick[k] && (!held_q[wake_id[k]] || !dst_q[wake_id[k]].valid || woken_q[wake_id[k]])) begin
        wake_ok = 1'b0;
      end
      for (int j = 0; j < k; j++) begin
        if (wake_pick[j] && wake_pick[k] && wake_id[j] == wake_id[k]) begin
          wake_ok = 1'b0;
        end
      end
    end
  end

  m_wakeup :
  assume property (@(posedge clk) !rst_n || wake_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      woken_q <= '0;
    end else begin
      for (int k = 0; k < NumLateLanes; k++) begin
        if (wake_pick[k]) begin
          woken_q[wake_id[k]] <= 1'b1;
        end
      end
      for (int i = 0; i < BundleWidth; i++) begin
        if (disp_valid && lane_valid[i]) begin
          woken_q[entry[i].rob_id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BundleWidth; i++) begin
      if (disp_valid && lane_valid[i]) begin
        age_q[entry[i].rob_id] <= entry[i].age;
        dst_q[entry[i].rob_id] <= entry[i].dst_tag;
      end
    end
  end

`ifdef DSC_ROB_INDUCTION
  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // The ROB's row lists, the rows of the pool, the commit stage and the
  // checker's uops in flight are tied together here for the induction tasks
  // only, because they slow the bounded proof. The job file leaves the
  // invariants on ages out of the task that closes. A position counts the
  // entries of a thread from column 0 of its head row.

  // List slot width of dsc_rob, a local constant there
  localparam int SlotWidth = RobRowWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RobColWidth-1:0] col_t;
  typedef logic [4:0] pos_t;

  slot_t [NumThreads-1:0] list_tail;
  pos_t  [NumThreads-1:0] tail_pos;
  age_t  [NumThreads-1:0] head_age;

  assign list_tail = u_rob.u_rows.list_tail_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      if (u_rob.list_count[t] == '0) begin
        tail_pos[t] = pos_t'(u_rob.head_col[t]);
      end else begin
        tail_pos[t] = pos_t'({u_rob.list_count[t] - row_t'(1), 2'b00}) + pos_t'(tail_col_q[t]);
      end
      head_age[t] = next_age_q[t] - age_t'(tail_pos[t] - pos_t'(u_rob.head_col[t]));
    end
  end

  // Entries of the listed rows
  slot_t [RobRows-1:0]              row_distance;
  logic  [RobRows-1:0][RobCols-1:0] written;
  logic  [RobRows-1:0][RobCols-1:0] waiting;
  age_t  [RobRows-1:0][RobCols-1:0] expected_age;

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      thread_t owner;
      owner           = u_rob.row_owner_q[r];
      row_distance[r] = slot_t'(u_rob.row_slot[r] - u_rob.list_head[owner]);
      for (int c = 0; c < RobCols; c++) begin
        pos_t position;
        position           = pos_t'({row_distance[r][1:0], col_t'(c)});
        written[r][c]      = u_rob.row_alloc_q[r] && position < tail_pos[owner];
        waiting[r][c]      = written[r][c] && position >= pos_t'(u_rob.head_col[owner]);
        expected_age[r][c] = head_age[owner] + age_t'(position - pos_t'(u_rob.head_col[owner]));
      end
    end
  end

  // Commit stage
  logic    [CommitWidth-1:0] group_valid;
  thread_t                   group_thread;
  rob_id_t [CommitWidth-1:0] group_id;
  logic    [ RobEntries-1:0] in_group;
  age_t    [CommitWidth-1:0] group_age;
  logic    [            2:0] group_size;

  assign group_valid  = u_rob.u_commit.group_valid_q;
  assign group_thread = u_rob.u_commit.group_thread_q;
  assign group_id     = u_rob.u_commit.group_id;

  always_comb begin
    in_group   = '0;
    group_size = '0;
    for (int i = 0; i < CommitWidth; i++) begin
      if (group_valid[i]) begin
        in_group[group_id[i]] = 1'b1;
        group_size = group_size + 3'd1;
      end
    end
    for (int i = 0; i < CommitWidth; i++) begin
      group_age[i] = head_age[group_thread] - age_t'(group_size) + age_t'(i);
    end
  end

  // Lists and tails
  logic [NumThreads-1:0] list_ok;
  logic [NumThreads-1:0] tail_ok;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      slot_t last;
      last = list_tail[t] - slot_t'(1);
      list_ok[t] = list_tail[t] == u_rob.list_head[t] + slot_t'(u_rob.list_count[t])
          && !u_rob.tail_cut[t];
      for (int k = 0; k < RobRows; k++) begin
        row_t row;
        row = u_rob.list_row[t][u_rob.list_head[t]+slot_t'(k)];
        if (k < int'(u_rob.list_count[t]) && !(u_rob.row_alloc_q[row]
            && u_rob.row_owner_q[row] == thread_t'(t)
            && u_rob.row_slot[row] == u_rob.list_head[t] + slot_t'(k))) begin
          list_ok[t] = 1'b0;
        end
      end
      for (int k = 0; k < 3; k++) begin
        if (u_rob.head_row[t][k] != u_rob.list_row[t][u_rob.list_head[t]+slot_t'(k)]) begin
          list_ok[t] = 1'b0;
        end
      end
      if (u_rob.list_count[t] != '0) begin
        tail_ok[t] = tail_open_q[t] && tail_row_q[t] == u_rob.list_row[t][last]
            && tail_col_q[t] != '0 && tail_col_q[t] <= 3'd4
            && (u_rob.list_count[t] != row_t'(1) || 3'(u_rob.head_col[t]) <= tail_col_q[t]);
      end else begin
        tail_ok[t] = (!tail_open_q[t] || tail_col_q[t] == 3'd4) && u_rob.head_col[t] == '0;
      end
    end
  end

  // Rows of the pool
  logic [RobRows-1:0] row_ok;

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      thread_t owner;
      owner = u_rob.row_owner_q[r];
      row_ok[r] = row_busy_q[r] == (u_rob.row_alloc_q[r] || u_rob.row_release[r])
          && !(u_rob.row_alloc_q[r] && u_rob.row_release[r])
          && (!u_rob.row_alloc_q[r] || (row_distance[r] < slot_t'(u_rob.list_count[owner])
              && u_rob.list_row[owner][u_rob.row_slot[r]] == row_t'(r)));
    end
  end

  // Entries, against the checker's uops in flight
  logic [RobRows-1:0][RobCols-1:0] entry_ok;
  logic [RobRows-1:0][RobCols-1:0] age_ok;

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      for (int c = 0; c < RobCols; c++) begin
        int e;
        e = r * RobCols + c;
        entry_ok[r][c] = u_rob.u_formal_chk.live_q[e] == (waiting[r][c] || in_group[e])
            && (!u_rob.row_alloc_q[r] || u_rob.state[r][c].valid == written[r][c])
            && (!waiting[r][c] || u_rob.u_formal_chk.thread_q[e] == u_rob.row_owner_q[r]);
        age_ok[r][c] = !waiting[r][c] || u_rob.u_formal_chk.age_q[e] == expected_age[r][c];
      end
    end
  end

  // The group is a run of the oldest uops of its thread, in rows that are
  // released or in the head row before its head
  logic [CommitWidth-1:0] group_ok;
  logic [CommitWidth-1:0] group_age_ok;

  always_comb begin
    for (int i = 0; i < CommitWidth; i++) begin
      row_t row;
      col_t col;
      row = group_id[i][RobIdWidth-1:RobColWidth];
      col = group_id[i][RobColWidth-1:0];
      group_ok[i] = (i == 0 || group_valid[i-1] || !group_valid[i])
          && (!group_valid[i] || (u_rob.u_formal_chk.thread_q[group_id[i]] == group_thread
              && (u_rob.row_release[row] || (u_rob.row_alloc_q[row]
                  && u_rob.row_owner_q[row] == group_thread && row_distance[row] == '0
                  && col < u_rob.head_col[group_thread]))));
      group_age_ok[i] = !group_valid[i] || u_rob.u_formal_chk.age_q[group_id[i]] == group_age[i];
    end
  end

  always_comb begin
    if (rst_n) begin
      a_list : assert (&list_ok);
      a_tail : assert (&tail_ok);
      a_rows : assert (&row_ok);
      a_entries : assert (&entry_ok);
      a_ages : assert (&age_ok);
      a_group : assert (&group_ok);
      a_group_ages : assert (&group_age_ok);
      a_lane_idle : assert (u_rob.u_flush.take_q == '0 && u_rob.u_flush.mispredict_q == '0);
    end
  end

`ifdef DSC_ROB_AGES
  // The group's ages are proved with the entries' ages assumed in the cycle
  // before only, and the entries' ages with the group's assumed in every
  // cycle. Together they hold by induction over cycles, because the step of
  // the group's ages never uses the entries' ages of the same cycle.
  logic ages_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ages_q <= 1'b1;
    end else begin
      ages_q <= &age_ok;
    end
  end

  always_comb begin
    if (rst_n) begin
      m_ages_before : assume (ages_q);
    end
  end
`endif
`endif

endmodule
