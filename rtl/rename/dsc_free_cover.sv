// =============================================================================
// dsc_free_cover.sv : cover points of releases meeting allocations
// =============================================================================

module dsc_free_cover
  import dsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pop,
    input thread_t                   pop_thread,
    input logic    [            2:0] int_count,
    input logic    [            2:0] fp_count,
    input logic                      release_valid,
    input thread_t                   release_thread,
    input logic    [CommitWidth-1:0] release_int,
    input logic    [CommitWidth-1:0] release_fp
);

  logic same_thread;

  assign same_thread = pop && release_valid && pop_thread == release_thread;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); c_release_meets_alloc_int :
  cover property (same_thread && int_count != '0 && |release_int);

  c_release_meets_alloc_fp :
  cover property (same_thread && fp_count != '0 && |release_fp);

endmodule

bind dsc_free dsc_free_cover u_free_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .pop           (alloc.pop),
    .pop_thread    (alloc.thread),
    .int_count     (alloc.int_count),
    .fp_count      (alloc.fp_count),
    .release_valid (releases.valid),
    .release_thread(releases.thread),
    .release_int   (releases.int_valid),
    .release_fp    (releases.fp_valid)
);
