// =============================================================================
// dsc_free_chk.sv : free-list pointer and count checks
// =============================================================================

module dsc_free_chk #(
    parameter int DEPTH      = 128,
    parameter int RESET_FREE = 97
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              2:0] pop_count,
    input logic [              2:0] push_count,
    input logic [              2:0] commit_count,
    input logic                     flush,
    input logic                     restore,
    input logic [$clog2(DEPTH)-1:0] restore_ptr,
    input logic [$clog2(DEPTH)-1:0] repair_ptr,
    input logic [              7:0] repair_free,
    input logic [$clog2(DEPTH)-1:0] alloc_q,
    input logic [$clog2(DEPTH)-1:0] commit_q,
    input logic [$clog2(DEPTH)-1:0] tail_q,
    input logic [              7:0] free_count
);

  localparam int PtrWidth = $clog2(DEPTH);

  function automatic int distance(logic [PtrWidth-1:0] from, logic [PtrWidth-1:0] to);
    return (int'(to) + DEPTH - int'(from)) % DEPTH;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Allocation
  // ===========================================================================

  // A pop never takes a slot that holds no free tag
  a_pop_within_free :
  assert property (int'(pop_count) <= int'(free_count))
  else $error("pop of %0d with %0d free", pop_count, free_count);

  // Every committed allocation releases exactly one tag of its class
  a_push_per_commit :
  assert property (push_count == commit_count)
  else $error("%0d releases for %0d commits", push_count, commit_count);

  // ===========================================================================
  // Pointer order
  // ===========================================================================

  // The commit head trails the allocation head, which trails the tail
  int allocated_span;
  int free_span;
  int held_span;

  assign allocated_span = distance(commit_q, alloc_q);
  assign free_span      = distance(alloc_q, tail_q);
  assign held_span      = distance(commit_q, tail_q);

  a_pointer_order :
  assert property (allocated_span + free_span == held_span);

  // Tags behind the commit head are the ones the architectural map holds
  a_commit_to_tail :
  assert property (held_span == RESET_FREE);

  a_count_bound :
  assert property (int'(free_count) <= RESET_FREE);

  a_flush_to_commit :
  assert property (flush |=> alloc_q == commit_q);

  // Thread select counts a repairing thread's tags by the repair heads in
  // repair cycle 1, and the list must hold at least that many after the
  // restore
  logic repair_restore;

  assign repair_restore = restore && !flush && restore_ptr == repair_ptr;

  a_repair_free_held :
  assert property (repair_restore |=> free_count >= $past(repair_free))
  else $error("%0d free after the restore, %0d counted before it", free_count, $past(repair_free));

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_contents :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> int'(free_count) == RESET_FREE);

  c_six_pops :
  cover property (pop_count == 3'd6 && push_count == 3'd6);

  c_flush_with_pops :
  cover property (flush && alloc_q != commit_q);

  c_restore :
  cover property (restore);

  c_repair_below_free :
  cover property (repair_restore && repair_free > free_count);

endmodule

bind dsc_free_list dsc_free_chk #(
    .DEPTH     (DEPTH),
    .RESET_FREE(RESET_FREE)
) u_free_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pop_count   (pop_count),
    .push_count  (push_count),
    .commit_count(commit_count),
    .flush       (flush),
    .restore     (restore),
    .restore_ptr (restore_ptr),
    .repair_ptr  (repair_ptr),
    .repair_free (repair_free),
    .alloc_q     (alloc_q),
    .commit_q    (commit_q),
    .tail_q      (tail_q),
    .free_count  (free_count)
);
