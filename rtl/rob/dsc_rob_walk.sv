// =============================================================================
// dsc_rob_walk.sv : reorder buffer read-out for the rename walk
// =============================================================================

module dsc_rob_walk
  import dsc_pkg::*;
#(
    parameter int SlotWidth = RobRowWidth,
    parameter int ListDepth = 2 ** SlotWidth
) (
    input logic clk,
    input logic rst_n,

    // Row lists and entries of both threads
    input logic       [NumThreads-1:0][  ListDepth-1:0][RobRowWidth-1:0] list_row,
    input logic       [NumThreads-1:0][  SlotWidth-1:0]                  list_head,
    input logic       [NumThreads-1:0][RobColWidth-1:0]                  head_col,
    input logic       [   RobRows-1:0][  SlotWidth-1:0]                  row_slot,
    input logic       [   RobRows-1:0][    RobCols-1:0]                  entry_valid,
    input logic       [   RobRows-1:0][    RobCols-1:0]                  entry_unresolved,
    input map_write_t [   RobRows-1:0][    RobCols-1:0]                  entry_write,
    input ckpt_ref_t  [   RobRows-1:0][    RobCols-1:0]                  entry_ckpt,

    // A flush of the walking thread ends the read-out
    input logic [NumThreads-1:0] flush,

    dsc_walk_if.rob walk
);

  localparam int WindowRows = 3;
  localparam int LeftWidth = SlotWidth + RobColWidth + 1;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RobRowWidth-1:0] row_t;
  typedef logic [RobColWidth-1:0] col_t;
  typedef logic [LeftWidth-1:0] left_t;

  // ===========================================================================
  // Read pointer
  // ===========================================================================

  logic    active_q;
  thread_t thread_q;
  slot_t   slot_q;
  col_t    col_q;
  left_t   left_q;

  logic    go;

  // A start takes the read pointer at the oldest uncommitted entry, and the
  // first entries are read in the next cycle. Reading them in the start
  // cycle does not fit behind the start request. The count of entries up to
  // the branch includes the dead columns of cut rows on the way.
  logic    start;
  thread_t start_thread;
  slot_t   start_slot;
  col_t    start_col;
  left_t   start_left;

  always_comb begin
    row_t  last_row;
    col_t  last_col;
    slot_t distance;
    last_row     = walk.last[RobIdWidth-1:RobColWidth];
    last_col     = walk.last[RobColWidth-1:0];
    distance     = row_slot[last_row] - list_head[walk.thread];
    start        = walk.start;
    start_thread = walk.thread;
    start_slot   = list_head[walk.thread];
    start_col    = head_col[walk.thread];
    start_left   = {1'b0, distance, last_col} - left_t'(head_col[walk.thread]) + left_t'(1);
  end

  // A new start replaces the running walk
  assign go = active_q && !start && walk.pause[thread_q] && !flush[thread_q];

  // ===========================================================================
  // Window of six entries
  // ===========================================================================

  row_t       [    WindowRows-1:0] window_row;
  logic       [   CommitWidth-1:0] lane_take;
  map_write_t [   CommitWidth-1:0] lane_write;
  logic       [CkptsPerThread-1:0] keep;
  logic                            last_group;

  always_comb begin
    for (int k = 0; k < WindowRows; k++) begin
      window_row[k] = list_row[thread_q][slot_q+slot_t'(k)];
    end
    keep = '0;
    for (int i = 0; i < WalkWidth; i++) begin
      logic [3:0] position;
      row_t       row;
      col_t       column;
      position      = 4'(i) + 4'(col_q);
      row           = window_row[position[3:2]];
      column        = position[1:0];
      lane_take[i]  = go && (left_t'(i) < left_q) && entry_valid[row][column];
      lane_write[i] = entry_write[row][column];
      if (lane_take[i] && entry_unresolved[row][column] && entry_ckpt[row][column].valid) begin
        keep[entry_ckpt[row][column].id] = 1'b1;
      end
    end
    last_group = go && (left_q <= left_t'(WalkWidth));
  end

  // ===========================================================================
  // Registered lanes
  // ===========================================================================

  logic       [     WalkWidth-1:0] lane_valid_q;
  map_write_t [     WalkWidth-1:0] lane_q;
  logic                            done_q;
  logic       [CkptsPerThread-1:0] keep_q;

  logic       [               3:0] next_position;

  assign next_position = 4'(col_q) + 4'(WalkWidth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      thread_q     <= '0;
      slot_q       <= '0;
      col_q        <= '0;
      left_q       <= '0;
      lane_valid_q <= '0;
      done_q       <= 1'b0;
      keep_q       <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        thread_q <= start_thread;
        slot_q   <= start_slot;
        col_q    <= start_col;
        left_q   <= start_left;
      end else begin
        active_q <= go && !last_group;
        slot_q   <= slot_q + slot_t'(next_position[3:2]);
        col_q    <= next_position[1:0];
        left_q   <= left_q - left_t'(WalkWidth);
      end
      lane_valid_q <= lane_take;
      done_q       <= last_group;
      keep_q       <= keep;
    end
  end

  always_ff @(posedge clk) begin
    lane_q <= lane_write;
  end

  assign walk.lane_valid = lane_valid_q;
  assign walk.lane       = lane_q;
  assign walk.done       = done_q;
  assign walk.keep       = keep_q;

endmodule
