// =============================================================================
// dsc_rob.sv : reorder buffer, completion, commit, traps and flush
// =============================================================================

module dsc_rob
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dsc_rob_if.rob        dispatch,
    dsc_release_if.rob    free_list,
    dsc_flush_if.rob      flush,
    dsc_walk_if.rob       walk,
    dsc_commit_if.rob     retire,
    dsc_resolve_if.listen resolve,
    dsc_poison_if.listen  poison,
    dsc_event_if.rob      events,

    // Completion lanes
    input logic      [NumCompLanes-1:0] comp_valid,
    input complete_t [NumCompLanes-1:0] comp,

    // Commit, trap and flush
    output logic    [CommitWidth-1:0] commit_valid,
    output thread_t                   commit_thread,
    output commit_t [CommitWidth-1:0] commit,
    output logic                      trap_valid,
    output trap_t                     trap,
    output logic    [ NumThreads-1:0] flush_valid,
    output logic    [ NumThreads-1:0] flush_all,
    output age_t    [ NumThreads-1:0] flush_age,
    output pc_t     [ NumThreads-1:0] flush_pc
);

  // ===========================================================================
  // Types and sizes
  // ===========================================================================

  // Row list of a thread, a circular queue of row numbers in program order
  localparam int SlotWidth = 6;
  localparam int ListDepth = 2 ** SlotWidth;
  localparam int WindowRows = 3;
  localparam int WindowSlots = 2 * RobCols + 1;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RobRowWidth-1:0] row_t;
  typedef logic [RobColWidth-1:0] col_t;

  typedef struct packed {
    logic valid;
    logic done;
    logic exception;
    logic mispredict;
    logic resolved;
    logic needs_resolve;
    logic serial;
    logic fence;
  } state_t;

  typedef struct packed {
    age_t      age;
    pc_t       pc;
    logic      rvc;
    areg_ref_t dst;
    ptag_ref_t dst_tag;
    logic      load;
    logic      store;
    ckpt_ref_t ckpt;
  } payload_t;

  typedef struct packed {
    thread_t              thread;
    rob_id_t              rob_id;
    logic                 exception;
    cause_t               cause;
    logic [XlenWidth-1:0] tval;
  } comp_stage_t;

  // Each takes one field of the id, so the other bits are unused by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_t row_of(rob_id_t id);
    return id[RobIdWidth-1:RobColWidth];
  endfunction

  function automatic col_t col_of(rob_id_t id);
    return id[RobColWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // State
  // ===========================================================================

  state_t   [    RobRows-1:0][  RobCols-1:0] state_q;
  state_t   [    RobRows-1:0][  RobCols-1:0] state_d;
  payload_t [    RobRows-1:0][  RobCols-1:0] payload_q;

  logic     [    RobRows-1:0]                row_alloc_q;
  logic     [    RobRows-1:0]                row_owner_q;
  slot_t    [    RobRows-1:0]                row_slot_q;

  row_t     [ NumThreads-1:0][ListDepth-1:0] list_row_q;
  slot_t    [ NumThreads-1:0]                list_head_q;
  slot_t    [ NumThreads-1:0]                list_tail_q;
  row_t     [ NumThreads-1:0]                list_count_q;
  col_t     [ NumThreads-1:0]                head_col_q;
  logic     [ NumThreads-1:0][          7:0] uops_held_q;
  logic     [ NumThreads-1:0]                tail_cut_q;

  thread_t                                   last_thread_q;

  // Flush acting this cycle, partial ones keep the uops up to the branch
  logic     [ NumThreads-1:0]                flush_q;
  logic     [ NumThreads-1:0]                flush_all_q;
  age_t     [ NumThreads-1:0]                flush_age_q;
  pc_t      [ NumThreads-1:0]                flush_pc_q;
  rob_id_t  [ NumThreads-1:0]                cut_id_q;

  // Resolutions taken this cycle, and mispredicts among them
  logic     [ NumThreads-1:0]                res_take;
  logic     [ NumThreads-1:0]                cut_take;

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  logic                                      disp_ok;
  logic     [BundleWidth-1:0]                write_ok;
  logic     [            1:0]                append_ok;
  slot_t    [            1:0]                append_slot;
  logic     [    RobRows-1:0]                squash_rows;
  logic     [            2:0]                disp_count;
  logic     [            1:0]                append_count;

  // A dispatch of a thread in its flush cycle is squashed, and its new rows go back
  assign disp_ok = dispatch.valid && !flush_q[dispatch.thread];

  always_comb begin
    disp_count = '0;
    for (int i = 0; i < BundleWidth; i++) begin
      write_ok[i] = disp_ok && dispatch.lane_valid[i];
      disp_count  = disp_count + 3'(write_ok[i]);
    end
  end

  always_comb begin
    append_count = '0;
    squash_rows  = '0;
    for (int k = 0; k < 2; k++) begin
      append_ok[k]   = dispatch.new_row_valid[k] && !flush_q[dispatch.thread];
      append_slot[k] = list_tail_q[dispatch.thread] + slot_t'(append_count);
      append_count   = append_count + 2'(append_ok[k]);
      if (dispatch.new_row_valid[k] && flush_q[dispatch.thread]) begin
        squash_rows[dispatch.new_row[k]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Squash region of this cycle's flush
  // ===========================================================================

  // A partial flush squashes the rows after the branch's row in the thread's
  // list and the columns after the branch in its own row
  logic  [NumThreads-1:0] partial;
  slot_t [NumThreads-1:0] cut_distance;
  row_t  [NumThreads-1:0] cut_row;
  col_t  [NumThreads-1:0] cut_col;
  logic  [   RobRows-1:0] flush_rows;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      partial[t]      = flush_q[t] && !flush_all_q[t];
      cut_row[t]      = row_of(cut_id_q[t]);
      cut_col[t]      = col_of(cut_id_q[t]);
      cut_distance[t] = row_slot_q[cut_row[t]] - list_head_q[t];
    end
    for (int r = 0; r < RobRows; r++) begin
      thread_t owner;
      owner = row_owner_q[r];
      flush_rows[r] = row_alloc_q[r] && flush_q[owner] && (flush_all_q[owner]
          || (row_slot_q[r] - list_head_q[owner]) > cut_distance[owner]);
    end
  end

  function automatic logic squashed(thread_t thread, rob_id_t id);
    return flush_q[thread] && (flush_all_q[thread] || flush_rows[row_of(id)] ||
                               (row_of(id) == cut_row[thread] && col_of(id) > cut_col[thread]));
  endfunction

  // ===========================================================================
  // Completion, staged one cycle
  // ===========================================================================

  logic        [NumCompLanes-1:0] comp_take;
  logic        [NumCompLanes-1:0] stage_valid_q;
  comp_stage_t [NumCompLanes-1:0] stage_q;
  logic        [NumCompLanes-1:0] stage_ok;

  // A completion whose poison meets this cycle's cancel is dropped
  always_comb begin
    for (int l = 0; l < NumCompLanes; l++) begin
      comp_take[l] = comp_valid[l] && ((comp[l].poison & poison.cancel) == '0) &&
          !squashed(comp[l].thread, comp[l].rob_id);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= comp_take;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumCompLanes; l++) begin
      if (comp_take[l]) begin
        stage_q[l].thread    <= comp[l].thread;
        stage_q[l].rob_id    <= comp[l].rob_id;
        stage_q[l].exception <= comp[l].exception;
        stage_q[l].cause     <= comp[l].cause;
        stage_q[l].tval      <= comp[l].tval;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NumCompLanes; l++) begin
      stage_ok[l] = stage_valid_q[l] && !squashed(stage_q[l].thread, stage_q[l].rob_id);
    end
  end

  // Views read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  rob_id_t [NumCompLanes-1:0]              stage_rob_id;
  logic    [     RobRows-1:0][RobCols-1:0] entry_valid;
  logic    [     RobRows-1:0][RobCols-1:0] entry_done;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int l = 0; l < NumCompLanes; l++) begin
      stage_rob_id[l] = stage_q[l].rob_id;
    end
    for (int r = 0; r < RobRows; r++) begin
      for (int c = 0; c < RobCols; c++) begin
        entry_valid[r][c] = state_q[r][c].valid;
        entry_done[r][c]  = state_q[r][c].done;
      end
    end
  end

  // ===========================================================================
  // Oldest exception per thread
  // ===========================================================================

  logic    [NumCompLanes-1:0]                exc_valid;
  thread_t [NumCompLanes-1:0]                exc_thread;
  slot_t   [NumCompLanes-1:0]                exc_slot;
  col_t    [NumCompLanes-1:0]                exc_col;
  cause_t  [NumCompLanes-1:0]                exc_cause;
  logic    [NumCompLanes-1:0][XlenWidth-1:0] exc_tval;
  cause_t  [  NumThreads-1:0]                trap_cause;
  slot_t   [  NumThreads-1:0]                cut_slot;
  logic    [  NumThreads-1:0][XlenWidth-1:0] trap_tval;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      cut_slot[t] = row_slot_q[cut_row[t]];
    end
    for (int l = 0; l < NumCompLanes; l++) begin
      exc_valid[l]  = stage_ok[l] && stage_q[l].exception;
      exc_thread[l] = stage_q[l].thread;
      exc_slot[l]   = row_slot_q[row_of(stage_q[l].rob_id)];
      exc_col[l]    = col_of(stage_q[l].rob_id);
      exc_cause[l]  = stage_q[l].cause;
      exc_tval[l]   = stage_q[l].tval;
    end
  end

  dsc_rob_exc #(
      .SlotWidth(SlotWidth)
  ) u_exc (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_valid (exc_valid),
      .lane_thread(exc_thread),
      .lane_slot  (exc_slot),
      .lane_col   (exc_col),
      .lane_cause (exc_cause),
      .lane_tval  (exc_tval),
      .list_head  (list_head_q),
      .flush      (flush_q & flush_all_q),
      .cut        (partial),
      .cut_slot   (cut_slot),
      .cut_col    (cut_col),
      .cause      (trap_cause),
      .tval       (trap_tval)
  );

  // ===========================================================================
  // Entries written at dispatch
  // ===========================================================================

  row_t     [BundleWidth-1:0] write_row;
  col_t     [BundleWidth-1:0] write_col;
  state_t   [BundleWidth-1:0] write_state;
  payload_t [BundleWidth-1:0] write_payload;

  always_comb begin
    for (int i = 0; i < BundleWidth; i++) begin
      write_row[i] = row_of(dispatch.entry[i].rob_id);
      write_col[i] = col_of(dispatch.entry[i].rob_id);

      write_state[i] = '0;
      write_state[i].valid = 1'b1;
      write_state[i].needs_resolve = dispatch.entry[i].fu inside {FuBr, FuJalr};
      write_state[i].serial = is_serializing(dispatch.entry[i].fu);
      write_state[i].fence = (dispatch.entry[i].fu == FuSys)
          && (dispatch.entry[i].op inside {OpSysFenceI, OpSysSfenceVma});

      write_payload[i].age = dispatch.entry[i].age;
      write_payload[i].pc = dispatch.entry[i].pc;
      write_payload[i].rvc = dispatch.entry[i].rvc;
      write_payload[i].dst = dispatch.entry[i].dst;
      write_payload[i].dst_tag = dispatch.entry[i].dst_tag;
      write_payload[i].load = dispatch.entry[i].fu == FuLoad;
      write_payload[i].store = dispatch.entry[i].fu inside {FuStore, FuAmo};
      write_payload[i].ckpt = dispatch.entry[i].ckpt;
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_comb begin
    state_d = state_q;

    // Completion and resolution
    for (int l = 0; l < NumCompLanes; l++) begin
      row_t row;
      col_t col;
      row = row_of(stage_q[l].rob_id);
      col = col_of(stage_q[l].rob_id);
      if (stage_ok[l]) begin
        state_d[row][col].done = 1'b1;
        if (stage_q[l].exception) begin
          state_d[row][col].exception = 1'b1;
        end
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      row_t row;
      col_t col;
      row = row_of(resolve.res[t].rob_id);
      col = col_of(resolve.res[t].rob_id);
      if (res_take[t]) begin
        state_d[row][col].resolved = 1'b1;
        if (resolve.res[t].mispredict) begin
          state_d[row][col].mispredict = 1'b1;
        end
      end
    end

    // Squashed entries
    for (int r = 0; r < RobRows; r++) begin
      if (flush_rows[r]) begin
        state_d[r] = '0;
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      for (int c = 0; c < RobCols; c++) begin
        if (partial[t] && col_t'(c) > cut_col[t]) begin
          state_d[cut_row[t]][c] = '0;
        end
      end
    end

    // New rows start empty
    for (int k = 0; k < 2; k++) begin
      if (append_ok[k]) begin
        state_d[dispatch.new_row[k]] = '0;
      end
    end

    // Dispatch writes
    for (int i = 0; i < BundleWidth; i++) begin
      if (write_ok[i]) begin
        state_d[write_row[i]][write_col[i]] = write_state[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BundleWidth; i++) begin
      if (write_ok[i]) begin
        payload_q[write_row[i]][write_col[i]] <= write_payload[i];
      end
    end
  end

  // ===========================================================================
  // Commit select (C1)
  // ===========================================================================

  row_t    [NumThreads-1:0][WindowRows-1:0] win_row;
  logic    [NumThreads-1:0][WindowRows-1:0] win_live;
  logic    [NumThreads-1:0]                 ready;
  thread_t                                  sel_thread;
  logic                                     sel_any;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < WindowRows; k++) begin
        win_row[t][k]  = list_row_q[t][list_head_q[t]+slot_t'(k)];
        win_live[t][k] = list_count_q[t] > row_t'(k);
      end
    end
  end

  // Each thread's window is judged in parallel, so that thread select only
  // picks among finished results: rows 0 and 1 whole, column 0 of row 2.
  state_t [NumThreads-1:0][WindowSlots-1:0] win_state;
  state_t [NumThreads-1:0][CommitWidth-1:0] thread_lane;
  logic   [NumThreads-1:0][CommitWidth-1:0] thread_commit;
  logic   [NumThreads-1:0][CommitWidth-1:0] thread_trap;
  logic   [NumThreads-1:0][CommitWidth-1:0] thread_redirect;
  logic   [NumThreads-1:0][            2:0] thread_count;
  logic   [NumThreads-1:0][            3:0] thread_head_pos;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      for (int p = 0; p < WindowSlots; p++) begin
        win_state[t][p] = state_q[win_row[t][p/RobCols]][p%RobCols];
        win_state[t][p].valid = win_state[t][p].valid && win_live[t][p/RobCols];
      end
      for (int i = 0; i < CommitWidth; i++) begin
        thread_lane[t][i] = win_state[t][i+int'(head_col_q[t])];
      end
    end
  end

  // The group stops before an exception and after a serializing or
  // mispredicted uop, so that it never reaches uops squashed in this cycle
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      logic run;
      run = 1'b1;
      thread_count[t] = '0;
      for (int i = 0; i < CommitWidth; i++) begin
        logic ok;
        logic stop;
        ok = thread_lane[t][i].valid && thread_lane[t][i].done && !thread_lane[t][i].exception
            && (thread_lane[t][i].resolved || !thread_lane[t][i].needs_resolve);
        stop = thread_lane[t][i].serial || thread_lane[t][i].mispredict;
        thread_trap[t][i] = run && thread_lane[t][i].valid && thread_lane[t][i].exception;
        thread_commit[t][i] = run && ok;
        thread_redirect[t][i] = run && ok && thread_lane[t][i].serial;
        run = run && ok && !stop;
        thread_count[t] = thread_count[t] + 3'(thread_commit[t][i]);
      end
      thread_head_pos[t] = 4'(head_col_q[t]) + 4'(thread_count[t]);
    end
  end

  // A thread is ready when its oldest uop can commit or trap. A head that
  // points past the last live column of a row cut by a partial flush moves to
  // the next row instead. A cut tail row is passed as well, because dispatch
  // never refills it, and the list is then empty.
  logic [NumThreads-1:0] skip;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      ready[t] = (thread_commit[t][0] || thread_trap[t][0]) && !(flush_q[t] && flush_all_q[t])
          && !walk.pause[t];
      skip[t] = !thread_lane[t][0].valid
          && ((list_count_q[t] > row_t'(1)) || (list_count_q[t] == row_t'(1) && tail_cut_q[t]))
          && !(flush_q[t] && flush_all_q[t]);
    end
    sel_any = |ready;
    if (ready[0] && ready[1]) begin
      sel_thread = !last_thread_q;
    end else begin
      sel_thread = ready[1];
    end
  end

  // Payload of the selected thread
  row_t     [ WindowRows-1:0] sel_row;
  col_t                       sel_col;
  payload_t [WindowSlots-1:0] win_payload;
  rob_id_t  [WindowSlots-1:0] win_id;
  state_t   [CommitWidth-1:0] lane_state;
  payload_t [CommitWidth-1:0] lane_payload;
  rob_id_t  [CommitWidth-1:0] lane_id;
  pc_t      [CommitWidth-1:0] lane_next_pc;
  logic     [CommitWidth-1:0] lane_commit;
  logic     [CommitWidth-1:0] lane_trap;
  logic     [CommitWidth-1:0] lane_redirect;

  always_comb begin
    sel_row = win_row[sel_thread];
    sel_col = head_col_q[sel_thread];
    for (int p = 0; p < WindowSlots; p++) begin
      win_payload[p] = payload_q[sel_row[p/RobCols]][p%RobCols];
      win_id[p] = {sel_row[p/RobCols], col_t'(p % RobCols)};
    end
    for (int i = 0; i < CommitWidth; i++) begin
      lane_payload[i] = win_payload[i+int'(sel_col)];
      lane_id[i] = win_id[i+int'(sel_col)];
      lane_next_pc[i] = lane_payload[i].pc + (lane_payload[i].rvc ? pc_t'(2) : pc_t'(4));
    end
    lane_state    = thread_lane[sel_thread];
    lane_commit   = thread_commit[sel_thread] & {CommitWidth{sel_any}};
    lane_trap     = thread_trap[sel_thread] & {CommitWidth{sel_any}};
    lane_redirect = thread_redirect[sel_thread] & {CommitWidth{sel_any}};
  end

  logic [        1:0] rows_done;
  logic               group_trap;
  logic               group_redirect;
  logic               group_fence;
  pc_t                event_pc;
  pc_t                event_next_pc;
  logic [RobRows-1:0] commit_rows;

  always_comb begin
    group_trap     = 1'b0;
    group_redirect = 1'b0;
    group_fence    = 1'b0;
    event_pc       = '0;
    event_next_pc  = '0;
    for (int i = 0; i < CommitWidth; i++) begin
      if (lane_trap[i] || lane_redirect[i]) begin
        event_pc      = lane_payload[i].pc;
        event_next_pc = lane_next_pc[i];
      end
      group_trap     = group_trap || lane_trap[i];
      group_redirect = group_redirect || lane_redirect[i];
      group_fence    = group_fence || (lane_redirect[i] && lane_state[i].fence);
    end

    rows_done   = sel_any ? thread_head_pos[sel_thread][3:2] : '0;

    // A row returns to the pool when its column 3 commits
    commit_rows = '0;
    if (rows_done >= 2'd1) begin
      commit_rows[sel_row[0]] = 1'b1;
    end
    if (rows_done >= 2'd2) begin
      commit_rows[sel_row[1]] = 1'b1;
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (skip[t]) begin
        commit_rows[win_row[t][0]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Row lists and occupancy
  // ===========================================================================

  logic [RobRows-1:0] row_release_q;
  logic [NumThreads-1:0][7:0] squash_count;

  // Squashed uops of a partial flush, counted over the live entries
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      squash_count[t] = '0;
      for (int r = 0; r < RobRows; r++) begin
        for (int c = 0; c < RobCols; c++) begin
          if (state_q[r][c].valid && row_owner_q[r] == thread_t'(t)
              && (flush_rows[r] || (r == int'(cut_row[t]) && col_t'(c) > cut_col[t]))) begin
            squash_count[t] = squash_count[t] + 8'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_head_q   <= '0;
      list_tail_q   <= '0;
      list_count_q  <= '0;
      head_col_q    <= '0;
      uops_held_q   <= '0;
      row_alloc_q   <= '0;
      row_release_q <= '0;
      last_thread_q <= '0;
      tail_cut_q    <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        row_t rows_in;
        row_t rows_out;
        logic [7:0] uops_in;
        logic [7:0] uops_out;
        rows_in  = (dispatch.thread == thread_t'(t)) ? row_t'(append_count) : '0;
        uops_in  = (dispatch.thread == thread_t'(t)) ? 8'(disp_count) : '0;
        rows_out = (sel_any && sel_thread == thread_t'(t)) ? row_t'(thread_head_pos[t][3:2]) : '0;
        uops_out = (sel_any && sel_thread == thread_t'(t)) ? 8'(thread_count[t]) : '0;
        if (skip[t]) begin
          rows_out = row_t'(1);
        end
        if (flush_q[t] && flush_all_q[t]) begin
          list_head_q[t]  <= list_tail_q[t];
          list_count_q[t] <= '0;
          head_col_q[t]   <= '0;
          uops_held_q[t]  <= '0;
        end else if (flush_q[t]) begin
          // The list ends at the branch's row, which becomes the tail row
          list_head_q[t]  <= list_head_q[t] + slot_t'(rows_out);
          list_tail_q[t]  <= row_slot_q[cut_row[t]] + slot_t'(1);
          list_count_q[t] <= row_t'(cut_distance[t]) + row_t'(1) - rows_out;
          uops_held_q[t]  <= uops_held_q[t] - uops_out - squash_count[t];
          if (sel_any && sel_thread == thread_t'(t)) begin
            head_col_q[t] <= thread_head_pos[t][1:0];
          end
          if (skip[t]) begin
            head_col_q[t] <= '0;
          end
        end else begin
          list_head_q[t]  <= list_head_q[t] + slot_t'(rows_out);
          list_tail_q[t]  <= list_tail_q[t] + slot_t'(rows_in);
          list_count_q[t] <= list_count_q[t] + rows_in - rows_out;
          uops_held_q[t]  <= uops_held_q[t] + uops_in - uops_out;
          if (sel_any && sel_thread == thread_t'(t)) begin
            head_col_q[t] <= thread_head_pos[t][1:0];
          end
          if (skip[t]) begin
            head_col_q[t] <= '0;
          end
        end
      end

      // Tail row closed by a partial flush until the thread opens a new row
      for (int t = 0; t < NumThreads; t++) begin
        if (flush_q[t]) begin
          tail_cut_q[t] <= !flush_all_q[t];
        end else if (dispatch.thread == thread_t'(t) && |append_ok) begin
          tail_cut_q[t] <= 1'b0;
        end
      end

      row_alloc_q <= (row_alloc_q & ~commit_rows & ~flush_rows);
      for (int k = 0; k < 2; k++) begin
        if (append_ok[k]) begin
          row_alloc_q[dispatch.new_row[k]] <= 1'b1;
        end
      end
      row_release_q <= commit_rows | flush_rows | squash_rows;

      if (sel_any) begin
        last_thread_q <= sel_thread;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (append_ok[k]) begin
        list_row_q[dispatch.thread][append_slot[k]] <= dispatch.new_row[k];
        row_slot_q[dispatch.new_row[k]]             <= append_slot[k];
        row_owner_q[dispatch.new_row[k]]            <= dispatch.thread;
      end
    end
  end

  assign dispatch.row_release = row_release_q & {RobRows{rst_n}};

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      dispatch.rows_held[t] = list_count_q[t];
      dispatch.uops_held[t] = uops_held_q[t];
    end
  end

  // ===========================================================================
  // Resolutions
  // ===========================================================================

  // A resolution of a uop squashed by this cycle's flush is ignored. An
  // accepted mispredict truncates the thread after the branch next cycle, so
  // its commit later flushes nothing.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      res_take[t] = resolve.valid[t] &&
          !(flush_q[t] && (flush_all_q[t] || !age_younger(flush_age_q[t], resolve.res[t].age)));
      cut_take[t] = res_take[t] && resolve.res[t].mispredict;
    end
  end

  // ===========================================================================
  // Commit stage (C2)
  // ===========================================================================

  logic     [CommitWidth-1:0] group_valid_q;
  thread_t                    group_thread_q;
  payload_t [CommitWidth-1:0] group_payload_q;
  rob_id_t  [CommitWidth-1:0] group_id_q;
  logic                       trap_valid_q;
  trap_t                      trap_q;
  logic                       invalidate_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q  <= '0;
      group_thread_q <= '0;
      trap_valid_q   <= 1'b0;
      invalidate_q   <= 1'b0;
    end else begin
      group_valid_q  <= lane_commit;
      group_thread_q <= sel_thread;
      trap_valid_q   <= group_trap;
      invalidate_q   <= group_fence;
    end
  end

  always_ff @(posedge clk) begin
    group_payload_q <= lane_payload;
    group_id_q      <= lane_id;
    trap_q.thread   <= sel_thread;
    trap_q.pc       <= event_pc;
    trap_q.cause    <= trap_cause[sel_thread];
    trap_q.tval     <= trap_tval[sel_thread];
  end

  always_comb begin
    for (int i = 0; i < CommitWidth; i++) begin
      commit_valid[i]     = group_valid_q[i] && rst_n;
      commit[i].rob_id    = group_id_q[i];
      commit[i].pc        = group_payload_q[i].pc;
      commit[i].dst.valid = group_payload_q[i].dst_tag.valid;
      commit[i].dst.areg  = group_payload_q[i].dst.areg;
      commit[i].tag       = group_payload_q[i].dst_tag.tag;
      commit[i].store     = group_payload_q[i].store;
      commit[i].load      = group_payload_q[i].load;
    end
  end

  assign commit_thread     = group_thread_q;
  assign trap_valid        = trap_valid_q && rst_n;
  assign trap              = trap_q;

  assign retire.valid      = commit_valid;
  assign retire.thread     = commit_thread;
  assign retire.lane       = commit;
  assign retire.trap_valid = trap_valid;
  assign retire.trap       = trap;

  always_comb begin
    logic [2:0] group_count;
    group_count = '0;
    for (int i = 0; i < CommitWidth; i++) begin
      group_count = group_count + 3'(commit_valid[i]);
    end
    for (int t = 0; t < NumThreads; t++) begin
      events.commits[t] = (group_thread_q == thread_t'(t)) ? group_count : '0;
    end
  end

  // ===========================================================================
  // Architectural maps and release
  // ===========================================================================

  logic [CommitWidth-1:0] map_write;

  always_comb begin
    for (int i = 0; i < CommitWidth; i++) begin
      map_write[i] = commit_valid[i] && group_payload_q[i].dst_tag.valid;
    end
  end

  map_t  [ NumThreads-1:0] arch_map;
  areg_t [CommitWidth-1:0] group_dst;
  ptag_t [CommitWidth-1:0] group_tag;

  always_comb begin
    for (int i = 0; i < CommitWidth; i++) begin
      group_dst[i] = group_payload_q[i].dst.areg;
      group_tag[i] = group_payload_q[i].dst_tag.tag;
    end
  end

  dsc_rob_map u_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (map_write),
      .thread     (group_thread_q),
      .dst        (group_dst),
      .tag        (group_tag),
      .arch_map   (arch_map),
      .commit_head(walk.commit_head),
      .free_list  (free_list)
  );

  // ===========================================================================
  // Flush
  // ===========================================================================

  // A trap or a serializing commit flushes the whole thread in the cycle it
  // shows on the trap or commit port, and wins over a partial flush of the
  // thread due in that cycle
  pc_t flush_pc_d;
  logic [NumThreads-1:0] full_take;

  always_comb begin
    flush_pc_d = group_redirect ? event_next_pc : '0;
    for (int t = 0; t < NumThreads; t++) begin
      full_take[t] = (group_trap || group_redirect) && (sel_thread == thread_t'(t));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q     <= '0;
      flush_all_q <= '0;
      flush_age_q <= '0;
      flush_pc_q  <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        flush_q[t]     <= full_take[t] || cut_take[t];
        flush_all_q[t] <= full_take[t];
        if (full_take[t]) begin
          flush_age_q[t] <= '0;
          flush_pc_q[t]  <= flush_pc_d;
        end else if (cut_take[t]) begin
          flush_age_q[t] <= resolve.res[t].age + age_t'(1);
          flush_pc_q[t]  <= resolve.res[t].target;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumThreads; t++) begin
      if (cut_take[t]) begin
        cut_id_q[t] <= resolve.res[t].rob_id;
      end
    end
  end

  // Every thread shows a full flush while the engine is in reset
  assign flush_valid      = flush_q | {NumThreads{!rst_n}};
  assign flush_all        = flush_all_q | {NumThreads{!rst_n}};
  assign flush_age        = rst_n ? flush_age_q : '0;
  assign flush_pc         = rst_n ? flush_pc_q : '0;

  assign flush.valid      = flush_valid;
  assign flush.all        = flush_all;
  assign flush.age        = flush_age;
  assign flush.branch_id  = cut_id_q;
  assign flush.invalidate = invalidate_q && rst_n;
  assign flush.arch_map   = arch_map;

  // ===========================================================================
  // Oldest uncommitted uop
  // ===========================================================================

  logic [NumThreads-1:0] oldest_valid_q;
  age_t [NumThreads-1:0] oldest_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest_valid_q <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        oldest_valid_q[t] <= thread_lane[t][0].valid && !(flush_q[t] && flush_all_q[t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumThreads; t++) begin
      oldest_age_q[t] <= payload_q[win_row[t][0]][head_col_q[t]].age;
    end
  end

  assign flush.oldest_valid  = oldest_valid_q & {NumThreads{rst_n}};
  assign flush.oldest_age    = oldest_age_q;
  assign dispatch.head_valid = oldest_valid_q & {NumThreads{rst_n}};
  assign dispatch.head_age   = oldest_age_q;

  // ===========================================================================
  // Walk read-out
  // ===========================================================================

  logic       [RobRows-1:0][RobCols-1:0] entry_unresolved;
  map_write_t [RobRows-1:0][RobCols-1:0] entry_write;
  ckpt_ref_t  [RobRows-1:0][RobCols-1:0] entry_ckpt;

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      for (int c = 0; c < RobCols; c++) begin
        entry_unresolved[r][c] = state_q[r][c].needs_resolve && !state_q[r][c].resolved;
        entry_write[r][c] = '{
            valid: payload_q[r][c].dst_tag.valid,
            areg: payload_q[r][c].dst.areg,
            tag: payload_q[r][c].dst_tag.tag
        };
        entry_ckpt[r][c] = payload_q[r][c].ckpt;
      end
    end
  end

  dsc_rob_walk #(
      .SlotWidth(SlotWidth),
      .ListDepth(ListDepth)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .list_row        (list_row_q),
      .list_head       (list_head_q),
      .head_col        (head_col_q),
      .row_slot        (row_slot_q),
      .entry_valid     (entry_valid),
      .entry_unresolved(entry_unresolved),
      .entry_write     (entry_write),
      .entry_ckpt      (entry_ckpt),
      .flush           (flush_q),
      .walk            (walk)
  );

endmodule
