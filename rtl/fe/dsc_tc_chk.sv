// =============================================================================
// dsc_tc_chk.sv : trace cache assertions
// =============================================================================

module dsc_tc_chk
  import dsc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     treq_valid,
    input thread_t                  treq_thread,
    input logic    [NumThreads-1:0] treq_ready,
    input logic                     accept,
    input logic    [    TcWays-1:0] way_write,
    input logic                     fill_valid,
    input logic                     fill_bubble,
    input logic                     fill_ready,
    input logic                     invalidate,
    input logic    [NumThreads-1:0] flush_valid,
    input logic    [NumThreads-1:0] redirect,
    input logic    [NumThreads-1:0] outstanding,
    input logic                     tresp_valid,
    input thread_t                  tresp_thread,
    input logic                     tresp_hit,
    input logic                     line_valid,
    input logic    [NumThreads-1:0] block_done
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Request and response
  // ===========================================================================

  // No port takes a transfer in reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> (treq_ready == '0) && !fill_ready);

  a_response :
  assert property (accept |=> tresp_valid && (tresp_thread == $past(treq_thread)));
  a_no_stray_response :
  assert property (!accept |=> !tresp_valid);
  a_line_is_hit :
  assert property (line_valid == (tresp_valid && tresp_hit));

  // A thread with a decode block outstanding is taken only as a redirect
  a_outstanding :
  assert property (
      treq_valid && treq_ready[treq_thread] |-> !outstanding[treq_thread] || redirect[treq_thread]);
  a_miss_then_hold :
  assert property (
      tresp_valid && !tresp_hit && !flush_valid[tresp_thread] && !redirect[tresp_thread]
      |=> outstanding[$past(
      tresp_thread
  )]);
  a_flush_not_ready :
  assert property ((flush_valid & treq_ready) == '0);
  a_invalidate_not_ready :
  assert property (invalidate |-> treq_ready == '0);

  // ===========================================================================
  // Macros and fills
  // ===========================================================================

  // One port per macro: a fill write never meets a lookup
  a_one_port :
  assert property ((way_write != '0) |-> !accept);

  // A claimed fill is written within a bounded time: the port closes for it
  a_fill_bounded :
  assert property (fill_bubble && (redirect == '0) |-> fill_ready && (treq_ready == '0));
  a_one_write :
  assert property ($onehot0(way_write));
  a_no_write_on_invalidate :
  assert property (invalidate |-> way_write == '0);
  a_write_needs_fill :
  assert property ((way_write != '0) |-> fill_valid && fill_ready);

  // The end of a decode block reopens its thread's requests in the next cycle
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_block_done_reopens :
    assert property (
        block_done[t] && !(tresp_valid && !tresp_hit && (tresp_thread == thread_t'(t)))
        |=> !outstanding[t]);
  end

endmodule

bind dsc_tc dsc_tc_chk u_dsc_tc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .treq_valid  (treq_valid),
    .treq_thread (treq_thread),
    .treq_ready  (treq_ready),
    .accept      (accept),
    .way_write   (way_write),
    .fill_valid  (fill_if.valid),
    .fill_bubble (fill_bubble),
    .fill_ready  (fill_if.ready),
    .invalidate  (flush_if.invalidate),
    .flush_valid (flush_if.valid),
    .redirect    (redirect),
    .outstanding (outstanding),
    .tresp_valid (tresp_valid),
    .tresp_thread(tresp_thread),
    .tresp_hit   (tresp_hit),
    .line_valid  (line_if.valid),
    .block_done  (line_if.block_done)
);
