// =============================================================================
// dsc_rob_entry.sv : reorder buffer entries and completion staging
// =============================================================================

module dsc_rob_entry
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries written at dispatch, and rows appended empty
    input logic       [BundleWidth-1:0]                  write_ok,
    // The previous tag and the trace mark are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input rob_write_t [BundleWidth-1:0]                  write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [            1:0]                  append_ok,
    input logic       [            1:0][RobRowWidth-1:0] new_row,

    // Completion lanes and this cycle's cancel
    input logic      [NumCompLanes-1:0] comp_valid,
    input complete_t [NumCompLanes-1:0] comp,
    input poison_t                      cancel,

    // Late wakeups, the tag unused, and the owner of each row
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [NumLateLanes-1:0] late_valid,
    input late_wake_t [NumLateLanes-1:0] late,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [     RobRows-1:0] row_owner,

    // Accepted resolutions, with the row and column of each branch
    input logic [NumThreads-1:0]              res_take,
    input logic [NumThreads-1:0]              res_mispredict,
    input logic [NumThreads-1:0][RobRows-1:0] res_row,
    input logic [NumThreads-1:0][RobCols-1:0] res_col,

    // Squash region of this cycle's flush
    input logic [NumThreads-1:0]              flush,
    input logic [NumThreads-1:0]              flush_all,
    input logic [NumThreads-1:0]              partial,
    input logic [NumThreads-1:0][RobCols-1:0] cut_cols,
    input logic [   RobRows-1:0]              flush_rows,
    input logic [   RobRows-1:0][RobCols-1:0] entry_cut,

    // Entries
    output rob_state_t   [RobRows-1:0][RobCols-1:0] state,
    output rob_payload_t [RobRows-1:0][RobCols-1:0] payload,

    // Staged completions, and those that still stand
    output logic    [NumCompLanes-1:0]                stage_valid,
    output logic    [NumCompLanes-1:0]                stage_ok,
    output thread_t [NumCompLanes-1:0]                stage_thread,
    output rob_id_t [NumCompLanes-1:0]                stage_id,
    output logic    [NumCompLanes-1:0]                stage_exception,
    output cause_t  [NumCompLanes-1:0]                stage_cause,
    output logic    [NumCompLanes-1:0][XlenWidth-1:0] stage_tval
);

  typedef logic [RobRowWidth-1:0] row_t;
  typedef logic [RobColWidth-1:0] col_t;

  // Each takes one field of the id, so the other bits are unused by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_t row_of(rob_id_t id);
    return id[RobIdWidth-1:RobColWidth];
  endfunction

  function automatic col_t col_of(rob_id_t id);
    return id[RobColWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The entry's own mark lies after the branch of its row owner's lane, and
  // the owner of a live uop's row is the uop's thread
  function automatic logic squashed(thread_t thread, rob_id_t id);
    return flush[thread] && (flush_all[thread] || entry_cut[row_of(id)][col_of(id)]);
  endfunction

  // ===========================================================================
  // Completion, staged one cycle
  // ===========================================================================

  logic [NumCompLanes-1:0] comp_take;

  // A completion whose poison meets this cycle's cancel is dropped
  always_comb begin
    for (int l = 0; l < NumCompLanes; l++) begin
      comp_take[l] = comp_valid[l] && ((comp[l].poison & cancel) == '0) &&
          !squashed(comp[l].thread, comp[l].rob_id);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= comp_take;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumCompLanes; l++) begin
      if (comp_take[l]) begin
        stage_thread[l]    <= comp[l].thread;
        stage_id[l]        <= comp[l].rob_id;
        stage_exception[l] <= comp[l].exception;
        stage_cause[l]     <= comp[l].cause;
        stage_tval[l]      <= comp[l].tval;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NumCompLanes; l++) begin
      stage_ok[l] = stage_valid[l] && !squashed(stage_thread[l], stage_id[l]);
    end
  end

  // ===========================================================================
  // Late wakeups, staged one cycle
  // ===========================================================================

  // A wakeup is matched by thread and age, which name one uop among those
  // held. It is staged like a completion, so that both reach the entries in
  // the same cycle after their arrival. A wakeup of a uop squashed in its
  // arrival cycle meets no valid entry when it is matched.
  logic    [NumLateLanes-1:0] wake_valid;
  thread_t [NumLateLanes-1:0] wake_thread;
  age_t    [NumLateLanes-1:0] wake_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_valid <= '0;
    end else begin
      wake_valid <= late_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumLateLanes; k++) begin
      wake_thread[k] <= late[k].thread;
      wake_age[k]    <= late[k].age;
    end
  end

  logic [RobRows-1:0][RobCols-1:0] wake_hit;

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      for (int c = 0; c < RobCols; c++) begin
        logic hit;
        hit = 1'b0;
        for (int k = 0; k < NumLateLanes; k++) begin
          hit = hit || (wake_valid[k] && wake_thread[k] == row_owner[r]
              && wake_age[k] == payload[r][c].age);
        end
        wake_hit[r][c] = hit && state[r][c].valid;
      end
    end
  end

  // ===========================================================================
  // Entries written at dispatch
  // ===========================================================================

  row_t         [BundleWidth-1:0] write_row;
  col_t         [BundleWidth-1:0] write_col;
  rob_state_t   [BundleWidth-1:0] write_state;
  rob_payload_t [BundleWidth-1:0] write_payload;

  always_comb begin
    for (int i = 0; i < BundleWidth; i++) begin
      write_row[i] = row_of(write[i].rob_id);
      write_col[i] = col_of(write[i].rob_id);

      write_state[i] = '0;
      write_state[i].valid = 1'b1;
      write_state[i].needs_resolve = write[i].fu inside {FuBr, FuJalr};
      write_state[i].serial = is_serializing(write[i].fu);
      write_state[i].fence = (write[i].fu == FuSys)
          && (write[i].op inside {OpSysFenceI, OpSysSfenceVma});

      write_payload[i].age = write[i].age;
      write_payload[i].pc = write[i].pc;
      write_payload[i].rvc = write[i].rvc;
      write_payload[i].dst = write[i].dst;
      write_payload[i].dst_tag = write[i].dst_tag;
      write_payload[i].load = write[i].fu == FuLoad;
      write_payload[i].store = write[i].fu inside {FuStore, FuAmo};
      write_payload[i].ckpt = write[i].ckpt;
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  rob_state_t [RobRows-1:0][RobCols-1:0] state_d;

  always_comb begin
    state_d = state;

    // Completion, late wakeup and resolution
    for (int l = 0; l < NumCompLanes; l++) begin
      row_t row;
      col_t col;
      row = row_of(stage_id[l]);
      col = col_of(stage_id[l]);
      if (stage_ok[l]) begin
        if (l < NumIssuePorts) begin
          state_d[row][col].done = 1'b1;
        end else begin
          state_d[row][col].late = 1'b1;
        end
        if (stage_exception[l]) begin
          state_d[row][col].exception = 1'b1;
        end
      end
    end
    for (int r = 0; r < RobRows; r++) begin
      for (int c = 0; c < RobCols; c++) begin
        if (wake_hit[r][c]) begin
          state_d[r][c].woken = 1'b1;
        end
        if (state_d[r][c].late && (state_d[r][c].woken || !payload[r][c].dst_tag.valid)) begin
          state_d[r][c].done = 1'b1;
        end
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      for (int r = 0; r < RobRows; r++) begin
        for (int c = 0; c < RobCols; c++) begin
          if (res_take[t] && res_row[t][r] && res_col[t][c]) begin
            state_d[r][c].resolved = 1'b1;
            if (res_mispredict[t]) begin
              state_d[r][c].mispredict = 1'b1;
            end
          end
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
      for (int r = 0; r < RobRows; r++) begin
        for (int c = 0; c < RobCols; c++) begin
          if (partial[t] && res_row[t][r] && cut_cols[t][c]) begin
            state_d[r][c] = '0;
          end
        end
      end
    end

    // New rows start empty
    for (int k = 0; k < 2; k++) begin
      if (append_ok[k]) begin
        state_d[new_row[k]] = '0;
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
      state <= '0;
    end else begin
      state <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BundleWidth; i++) begin
      if (write_ok[i]) begin
        payload[write_row[i]][write_col[i]] <= write_payload[i];
      end
    end
  end

endmodule
