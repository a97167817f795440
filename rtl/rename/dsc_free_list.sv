// =============================================================================
// dsc_free_list.sv : circular free list of one thread and class
// =============================================================================

module dsc_free_list
  import dsc_pkg::*;
#(
    parameter int   DEPTH      = IntPregsPerThr,
    parameter int   RESET_FREE = IntPregsPerThr - NumIntArchRegs,
    parameter int   TAG_BASE   = 0,
    parameter logic FP         = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Allocation in R1
    input  logic  [            2:0] pop_count,
    output ptag_t [BundleWidth-1:0] head_tag,

    // Releases and committed allocations
    input logic                        push,
    input logic      [CommitWidth-1:0] push_valid,
    input preg_idx_t [CommitWidth-1:0] push_tag,
    input logic      [            2:0] commit_count,

    // Allocation head moves
    input logic                     flush,
    input logic                     restore,
    input logic [$clog2(DEPTH)-1:0] restore_ptr,

    // Head that a repair would restore
    input logic [$clog2(DEPTH)-1:0] repair_ptr,

    output logic [$clog2(DEPTH)-1:0] alloc_ptr,
    output logic [              7:0] free_count,
    output logic [              7:0] repair_free
);

  localparam int PtrWidth = $clog2(DEPTH);

  typedef logic [PtrWidth-1:0] ptr_t;

  // ===========================================================================
  // Pointer arithmetic
  // ===========================================================================

  function automatic ptr_t ptr_add(ptr_t ptr, logic [2:0] step);
    logic [PtrWidth:0] sum;
    sum = {1'b0, ptr} + (PtrWidth + 1)'(step);
    if (sum >= (PtrWidth + 1)'(DEPTH)) begin
      sum = sum - (PtrWidth + 1)'(DEPTH);
    end
    return sum[PtrWidth-1:0];
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  preg_idx_t [DEPTH-1:0] entry_q;
  ptr_t alloc_q;
  ptr_t commit_q;
  ptr_t tail_q;

  ptr_t alloc_d;
  ptr_t commit_d;
  ptr_t tail_d;

  // ===========================================================================
  // Head tags
  // ===========================================================================

  for (genvar i = 0; i < BundleWidth; i++) begin : g_head
    assign head_tag[i].fp  = FP;
    assign head_tag[i].idx = entry_q[ptr_add(alloc_q, 3'(i))];
  end

  // ===========================================================================
  // Push compaction
  // ===========================================================================

  // Pushes land in consecutive entries from the tail, whatever the lane mask.
  // Each lane's rank is decoded straight from the mask, and the thread match
  // only enables the entry writes, so that neither waits on the other.
  logic [CommitWidth-1:0][CommitWidth-1:0] lane_rank;
  logic [CommitWidth-1:0] compact_valid;
  preg_idx_t [CommitWidth-1:0] compact_tag;
  ptr_t [CommitWidth-1:0] compact_ptr;
  logic [CommitWidth:0] push_rank;
  logic [2:0] push_count;

  // The rank is kept one-hot and shifted by each set lane, so each lane
  // adds one mux level rather than a carry chain
  always_comb begin
    logic [CommitWidth:0] rank;
    rank = (CommitWidth + 1)'(1);
    for (int lane = 0; lane < CommitWidth; lane++) begin
      lane_rank[lane] = push_valid[lane] ? rank[CommitWidth-1:0] : '0;
      rank            = push_valid[lane] ? {rank[CommitWidth-1:0], 1'b0} : rank;
    end
    push_rank  = rank;
    push_count = '0;
    for (int k = 0; k <= CommitWidth; k++) begin
      if (push && rank[k]) begin
        push_count = 3'(k);
      end
    end
  end

  always_comb begin
    compact_valid = '0;
    compact_tag   = '0;
    for (int k = 0; k < CommitWidth; k++) begin
      for (int lane = 0; lane < CommitWidth; lane++) begin
        compact_valid[k] = compact_valid[k] | lane_rank[lane][k];
        compact_tag[k]   = compact_tag[k] | (lane_rank[lane][k] ? push_tag[lane] : '0);
      end
    end
  end

  // Every tail a push can reach is formed ahead, and the final rank selects
  // one, which keeps the pointer adder off the lane mask
  ptr_t [CommitWidth:0] tail_step;

  for (genvar k = 0; k <= CommitWidth; k++) begin : g_push_ptr
    assign tail_step[k] = ptr_add(tail_q, 3'(k));
  end

  assign compact_ptr = tail_step[CommitWidth-1:0];

  // ===========================================================================
  // Pointer updates
  // ===========================================================================

  always_comb begin
    tail_d = push ? '0 : tail_q;
    for (int k = 0; k <= CommitWidth; k++) begin
      tail_d = tail_d | ((push && push_rank[k]) ? tail_step[k] : '0);
    end
    commit_d = ptr_add(commit_q, commit_count);
    if (flush) begin
      alloc_d = commit_d;
    end else if (restore) begin
      alloc_d = restore_ptr;
    end else begin
      alloc_d = ptr_add(alloc_q, pop_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_q  <= '0;
      commit_q <= '0;
      tail_q   <= ptr_t'(RESET_FREE);
    end else begin
      alloc_q  <= alloc_d;
      commit_q <= commit_d;
      tail_q   <= tail_d;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  for (genvar j = 0; j < DEPTH; j++) begin : g_entry
    logic      write;
    preg_idx_t write_tag;

    always_comb begin
      write     = 1'b0;
      write_tag = '0;
      for (int k = 0; k < CommitWidth; k++) begin
        if (compact_ptr[k] == ptr_t'(j)) begin
          write     = write | (push && compact_valid[k]);
          write_tag = write_tag | compact_tag[k];
        end
      end
    end

    // Reset contents: the tags after the ones mapped at reset, ascending
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_q[j] <= (j < RESET_FREE) ? preg_idx_t'(TAG_BASE + (DEPTH - RESET_FREE) + j) : '0;
      end else if (write) begin
        entry_q[j] <= write_tag;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  function automatic logic [7:0] span(ptr_t from, ptr_t to);
    logic [PtrWidth:0] distance;
    distance = {1'b0, to} + (PtrWidth + 1)'(DEPTH) - {1'b0, from};
    if (distance >= (PtrWidth + 1)'(DEPTH)) begin
      distance = distance - (PtrWidth + 1)'(DEPTH);
    end
    return 8'(distance);
  endfunction

  assign free_count  = span(alloc_q, tail_q);

  // Tags free once the repair heads are restored. The tail only advances, so
  // this count is never above the free count after the restore.
  assign repair_free = span(repair_ptr, tail_q);

  assign alloc_ptr   = alloc_q;

endmodule
