// =============================================================================
// dsc_rob.sv : reorder buffer, completion, commit, traps and flush
// =============================================================================

module dsc_rob
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dsc_rob_if.rob       dispatch,
    dsc_release_if.rob   free_list,
    dsc_flush_if.rob     flush,
    dsc_walk_if.rob      walk,
    dsc_commit_if.rob    retire,
    dsc_resolve_if.rob   resolve,
    dsc_poison_if.listen poison,
    dsc_event_if.rob     events,

    // Completion and late wakeup lanes
    input logic       [NumCompLanes-1:0] comp_valid,
    input complete_t  [NumCompLanes-1:0] comp,
    input logic       [NumLateLanes-1:0] late_valid,
    input late_wake_t [NumLateLanes-1:0] late,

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

  // Row list of a thread, a circular queue of row numbers in program order.
  // A list never holds more rows than its row count can express, so the slots
  // wrap at the width of a row number.
  localparam int SlotWidth = RobRowWidth;
  localparam int ListDepth = 2 ** SlotWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RobRowWidth-1:0] row_t;
  typedef logic [RobColWidth-1:0] col_t;

  // ===========================================================================
  // Signals between the sub-units
  // ===========================================================================

  // Entries
  rob_state_t   [    RobRows-1:0][  RobCols-1:0] state;
  rob_payload_t [    RobRows-1:0][  RobCols-1:0] payload;

  // Row pool and lists
  logic         [            1:0]                append_ok;
  row_t         [ NumThreads-1:0][ListDepth-1:0] list_row;
  slot_t        [ NumThreads-1:0]                list_head;
  row_t         [ NumThreads-1:0][          2:0] head_row;
  row_t         [ NumThreads-1:0]                list_count;
  col_t         [ NumThreads-1:0]                head_col;
  logic         [ NumThreads-1:0]                tail_cut;
  logic         [    RobRows-1:0]                row_alloc_q;
  logic         [    RobRows-1:0]                row_owner_q;
  slot_t        [    RobRows-1:0]                row_slot;
  logic         [    RobRows-1:0]                row_release;

  // Flush acting this cycle, partial ones keep the uops up to the branch
  logic         [ NumThreads-1:0]                flush_now;
  logic         [ NumThreads-1:0]                flush_all_now;
  age_t         [ NumThreads-1:0]                flush_age_now;
  pc_t          [ NumThreads-1:0]                flush_pc_now;
  rob_id_t      [ NumThreads-1:0]                cut_id;
  logic         [ NumThreads-1:0]                res_take;
  logic         [ NumThreads-1:0]                res_mispredict;
  logic         [ NumThreads-1:0][  RobRows-1:0] res_row;
  logic         [ NumThreads-1:0][  RobCols-1:0] res_col;
  logic         [ NumThreads-1:0]                partial;
  slot_t        [ NumThreads-1:0]                cut_slot;
  col_t         [ NumThreads-1:0]                cut_col;
  logic         [ NumThreads-1:0][  RobCols-1:0] cut_cols;
  slot_t        [ NumThreads-1:0]                cut_distance;
  logic         [    RobRows-1:0]                flush_rows;
  logic         [    RobRows-1:0][  RobCols-1:0] entry_cut;

  // Commit pick
  logic         [ NumThreads-1:0]                ready;
  logic                                          sel_any;
  thread_t                                       sel_thread;
  logic         [ NumThreads-1:0]                skip;
  logic         [ NumThreads-1:0][          3:0] thread_head_pos;
  logic         [ NumThreads-1:0][          1:0] rows_done;
  logic         [    RobRows-1:0]                commit_rows;
  logic         [ NumThreads-1:0]                full_take;
  logic                                          full_redirect;
  pc_t                                           redirect_pc;
  logic                                          invalidate;

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  logic                                          disp_ok;
  logic         [BundleWidth-1:0]                write_ok;

  // A dispatch of a thread in its flush cycle is squashed
  assign disp_ok = dispatch.valid && !flush_now[dispatch.thread];

  always_comb begin
    for (int i = 0; i < BundleWidth; i++) begin
      write_ok[i] = disp_ok && dispatch.lane_valid[i];
    end
  end

  // ===========================================================================
  // Entries and completion
  // ===========================================================================

  logic    [NumCompLanes-1:0]                stage_valid;
  logic    [NumCompLanes-1:0]                stage_ok;
  thread_t [NumCompLanes-1:0]                stage_thread;
  rob_id_t [NumCompLanes-1:0]                stage_rob_id;
  logic    [NumCompLanes-1:0]                stage_exception;
  cause_t  [NumCompLanes-1:0]                stage_cause;
  logic    [NumCompLanes-1:0][XlenWidth-1:0] stage_tval;
  rob_id_t [  NumThreads-1:0]                lane_id;
  age_t    [  NumThreads-1:0]                lane_age;
  logic    [  NumThreads-1:0]                lane_mispredict;
  rob_id_t [  NumThreads-1:0]                res_id;
  pc_t     [  NumThreads-1:0]                res_target;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      lane_id[t]         = resolve.early_res[t].rob_id;
      lane_age[t]        = resolve.early_res[t].age;
      lane_mispredict[t] = resolve.early_res[t].mispredict;
      res_id[t]          = resolve.res[t].rob_id;
      res_target[t]      = resolve.res[t].target;
    end
  end

  dsc_rob_entry u_entry (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_ok       (write_ok),
      .write          (dispatch.entry),
      .append_ok      (append_ok),
      .new_row        (dispatch.new_row),
      .comp_valid     (comp_valid),
      .comp           (comp),
      .cancel         (poison.cancel),
      .late_valid     (late_valid),
      .late           (late),
      .row_owner      (row_owner_q),
      .res_take       (res_take),
      .res_mispredict (res_mispredict),
      .res_row        (res_row),
      .res_col        (res_col),
      .flush          (flush_now),
      .flush_all      (flush_all_now),
      .partial        (partial),
      .cut_cols       (cut_cols),
      .flush_rows     (flush_rows),
      .entry_cut      (entry_cut),
      .state          (state),
      .payload        (payload),
      .stage_valid    (stage_valid),
      .stage_ok       (stage_ok),
      .stage_thread   (stage_thread),
      .stage_id       (stage_rob_id),
      .stage_exception(stage_exception),
      .stage_cause    (stage_cause),
      .stage_tval     (stage_tval)
  );

  // Views read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RobRows-1:0][RobCols-1:0] entry_done;
  logic [RobRows-1:0][RobCols-1:0] entry_late;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RobRows-1:0][RobCols-1:0] entry_valid;

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      for (int c = 0; c < RobCols; c++) begin
        entry_valid[r][c] = state[r][c].valid;
        entry_done[r][c]  = state[r][c].done;
        entry_late[r][c]  = state[r][c].late;
      end
    end
  end

  // ===========================================================================
  // Oldest exception per thread
  // ===========================================================================

  logic   [NumCompLanes-1:0]                exc_valid;
  slot_t  [NumCompLanes-1:0]                exc_slot;
  col_t   [NumCompLanes-1:0]                exc_col;
  cause_t [  NumThreads-1:0]                trap_cause;
  logic   [  NumThreads-1:0][XlenWidth-1:0] trap_tval;

  // The list slot of a completion's row is read as it arrives, because the
  // read does not fit in front of the selection. A row keeps its slot while
  // it holds uops.
  always_ff @(posedge clk) begin
    for (int l = 0; l < NumCompLanes; l++) begin
      exc_slot[l] <= row_slot[comp[l].rob_id[RobIdWidth-1:RobColWidth]];
    end
  end

  always_comb begin
    for (int l = 0; l < NumCompLanes; l++) begin
      exc_valid[l] = stage_valid[l] && stage_exception[l];
      exc_col[l]   = stage_rob_id[l][RobColWidth-1:0];
    end
  end

  dsc_rob_exc #(
      .SlotWidth(SlotWidth)
  ) u_exc (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_valid (exc_valid),
      .lane_thread(stage_thread),
      .lane_slot  (exc_slot),
      .lane_col   (exc_col),
      .lane_cause (stage_cause),
      .lane_tval  (stage_tval),
      .list_head  (list_head),
      .flush      (flush_now & flush_all_now),
      .cut        (partial),
      .cut_slot   (cut_slot),
      .cut_col    (cut_col),
      .cause      (trap_cause),
      .tval       (trap_tval)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================

  logic  [CommitWidth-1:0] map_write;
  areg_t [CommitWidth-1:0] map_dst;
  ptag_t [CommitWidth-1:0] map_tag;
  logic  [ NumThreads-1:0] oldest_valid;
  age_t  [ NumThreads-1:0] oldest_age;

  dsc_rob_commit u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .state          (state),
      .payload        (payload),
      .head_row       (head_row),
      .list_count     (list_count),
      .head_col       (head_col),
      .tail_cut       (tail_cut),
      .flush          (flush_now),
      .flush_all      (flush_all_now),
      .pause          (walk.pause),
      .trap_cause     (trap_cause),
      .trap_tval      (trap_tval),
      .ready          (ready),
      .sel_any        (sel_any),
      .sel_thread     (sel_thread),
      .skip           (skip),
      .thread_head_pos(thread_head_pos),
      .rows_done      (rows_done),
      .commit_rows    (commit_rows),
      .full_take      (full_take),
      .full_redirect  (full_redirect),
      .redirect_pc    (redirect_pc),
      .invalidate     (invalidate),
      .commit_valid   (commit_valid),
      .commit_thread  (commit_thread),
      .commit         (commit),
      .trap_valid     (trap_valid),
      .trap           (trap),
      .commit_count   (events.commits),
      .map_write      (map_write),
      .map_dst        (map_dst),
      .map_tag        (map_tag),
      .oldest_valid   (oldest_valid),
      .oldest_age     (oldest_age)
  );

  assign retire.valid        = commit_valid;
  assign retire.thread       = commit_thread;
  assign retire.lane         = commit;
  assign retire.trap_valid   = trap_valid;
  assign retire.trap         = trap;

  assign flush.oldest_valid  = oldest_valid;
  assign flush.oldest_age    = oldest_age;
  assign dispatch.head_valid = oldest_valid;
  assign dispatch.head_age   = oldest_age;

  // ===========================================================================
  // Row pool, lists and occupancy
  // ===========================================================================

  dsc_rob_rows #(
      .SlotWidth(SlotWidth),
      .ListDepth(ListDepth)
  ) u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_thread    (dispatch.thread),
      .new_row_valid  (dispatch.new_row_valid),
      .new_row        (dispatch.new_row),
      .sel_any        (sel_any),
      .sel_thread     (sel_thread),
      .thread_head_pos(thread_head_pos),
      .rows_done      (rows_done),
      .skip           (skip),
      .commit_rows    (commit_rows),
      .flush          (flush_now),
      .flush_all      (flush_all_now),
      .cut_slot       (cut_slot),
      .cut_distance   (cut_distance),
      .flush_rows     (flush_rows),
      .append_ok      (append_ok),
      .list_row       (list_row),
      .list_head      (list_head),
      .head_row       (head_row),
      .list_count     (list_count),
      .head_col       (head_col),
      .tail_cut       (tail_cut),
      .row_alloc      (row_alloc_q),
      .row_owner      (row_owner_q),
      .row_slot       (row_slot),
      .row_release    (row_release)
  );

  age_t [BundleWidth-1:0] write_age;

  always_comb begin
    for (int i = 0; i < BundleWidth; i++) begin
      write_age[i] = dispatch.entry[i].age;
    end
  end

  dsc_rob_held u_held (
      .clk         (clk),
      .rst_n       (rst_n),
      .disp_valid  (dispatch.valid),
      .disp_thread (dispatch.thread),
      .lane_valid  (dispatch.lane_valid),
      .write_ok    (write_ok),
      .write_age   (write_age),
      .commit_count(events.commits),
      .flush       (flush_now),
      .flush_all   (flush_all_now),
      .flush_age   (flush_age_now),
      .uops_held   (dispatch.uops_held)
  );

  assign dispatch.row_release = row_release & {RobRows{rst_n}};
  assign dispatch.rows_held   = list_count;

  // ===========================================================================
  // Flush
  // ===========================================================================

  dsc_rob_flush #(
      .SlotWidth(SlotWidth)
  ) u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_valid     (resolve.early_valid),
      .lane_id        (lane_id),
      .lane_age       (lane_age),
      .lane_mispredict(lane_mispredict),
      .res_id         (res_id),
      .res_target     (res_target),
      .full_take      (full_take),
      .full_redirect  (full_redirect),
      .redirect_pc    (redirect_pc),
      .new_row_valid  (dispatch.new_row_valid),
      .new_row        (dispatch.new_row),
      .row_alloc      (row_alloc_q),
      .row_owner      (row_owner_q),
      .row_slot       (row_slot),
      .list_head      (list_head),
      .res_take       (res_take),
      .res_mispredict (res_mispredict),
      .res_row        (res_row),
      .res_col        (res_col),
      .flush          (flush_now),
      .flush_all      (flush_all_now),
      .flush_age      (flush_age_now),
      .flush_pc       (flush_pc_now),
      .cut_id         (cut_id),
      .partial        (partial),
      .cut_slot       (cut_slot),
      .cut_col        (cut_col),
      .cut_cols       (cut_cols),
      .cut_distance   (cut_distance),
      .flush_rows     (flush_rows),
      .entry_cut      (entry_cut)
  );

  // Every thread shows a full flush while the engine is in reset
  assign flush_valid      = flush_now | {NumThreads{!rst_n}};
  assign flush_all        = flush_all_now | {NumThreads{!rst_n}};
  assign flush_age        = rst_n ? flush_age_now : '0;
  assign flush_pc         = rst_n ? flush_pc_now : '0;

  assign flush.valid      = flush_valid;
  assign flush.squash     = flush_now;
  assign flush.all        = flush_all;
  assign flush.branch_id  = cut_id;
  assign flush.invalidate = invalidate;

  // The units take the age straight from its register, because a reset gate
  // would lie ahead of every squash compare. In reset they squash by flush_all
  // alone.
  assign flush.age        = flush_age_now;

  // ===========================================================================
  // Architectural maps and release
  // ===========================================================================

  map_t [NumThreads-1:0] arch_map;

  dsc_rob_map u_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (map_write),
      .thread     (commit_thread),
      .dst        (map_dst),
      .tag        (map_tag),
      .arch_map   (arch_map),
      .commit_head(walk.commit_head),
      .free_list  (free_list)
  );

  assign flush.arch_map = arch_map;

  // ===========================================================================
  // Walk read-out
  // ===========================================================================

  logic       [RobRows-1:0][RobCols-1:0] entry_unresolved;
  map_write_t [RobRows-1:0][RobCols-1:0] entry_write;
  ckpt_ref_t  [RobRows-1:0][RobCols-1:0] entry_ckpt;

  always_comb begin
    for (int r = 0; r < RobRows; r++) begin
      for (int c = 0; c < RobCols; c++) begin
        entry_unresolved[r][c] = state[r][c].needs_resolve && !state[r][c].resolved;
        entry_write[r][c] = '{
            valid: payload[r][c].dst_tag.valid,
            areg: payload[r][c].dst.areg,
            tag: payload[r][c].dst_tag.tag
        };
        entry_ckpt[r][c] = payload[r][c].ckpt;
      end
    end
  end

  dsc_rob_walk #(
      .SlotWidth(SlotWidth),
      .ListDepth(ListDepth)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .list_row        (list_row),
      .list_head       (list_head),
      .head_col        (head_col),
      .row_slot        (row_slot),
      .entry_valid     (entry_valid),
      .entry_unresolved(entry_unresolved),
      .entry_write     (entry_write),
      .entry_ckpt      (entry_ckpt),
      .flush           (flush_now),
      .walk            (walk)
  );

endmodule
