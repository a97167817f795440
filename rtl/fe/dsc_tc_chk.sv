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
    input logic    [NumThreads-1:0] flush_all,
    input logic    [NumThreads-1:0] redirect,
    input logic    [NumThreads-1:0] repair_due,
    input logic    [NumThreads-1:0] outstanding,
    input logic                     tresp_valid,
    input thread_t                  tresp_thread,
    input logic                     tresp_hit,
    input logic                     line_valid,
    input logic    [NumThreads-1:0] block_done,
    input logic                     trace_en,
    input logic                     tc_clock_en,
    input logic    [    TcWays-1:0] macro_enable,
    input logic    [    TcWays-1:0] hit_onehot,
    input logic                     state_write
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
      tresp_valid && !tresp_hit && !(flush_valid[tresp_thread] && flush_all[tresp_thread])
      && !redirect[tresp_thread]
      |=> outstanding[$past(
      tresp_thread
  )]);
  // Two redirects in one cycle leave the port to thread 0
  a_redirect_order :
  assert property ((redirect == '1) |-> !treq_ready[1]);
  // A partial flush leaves the port open only to a thread that resolved in the
  // cycle before without its request taken, and that thread has the port alone
  a_flush_not_ready :
  assert property ((flush_valid & (flush_all | ~repair_due) & treq_ready) == '0);
  a_repair_due_alone :
  assert property ((redirect == '0) && (repair_due != '0) |-> $onehot0(treq_ready));
  a_invalidate_not_ready :
  assert property (invalidate |-> treq_ready == '0);

  // ===========================================================================
  // Macros and fills
  // ===========================================================================

  // One port per macro: a fill write never meets a lookup
  a_one_port :
  assert property ((way_write != '0) |-> !accept);

  // A claimed fill is written within a bounded time: the port closes for it.
  // A disabled trace path drops the fill instead.
  a_fill_bounded :
  assert property (fill_bubble && trace_en && (redirect == '0) |-> fill_ready && (treq_ready == '0));
  a_one_write :
  assert property ($onehot0(way_write));
  a_no_write_on_invalidate :
  assert property (invalidate |-> way_write == '0);
  a_write_needs_fill :
  assert property ((way_write != '0) |-> fill_valid && fill_ready);

  // ===========================================================================
  // Power
  // ===========================================================================

  // Only the hit way's macros on a lookup, none on a miss, none when idle
  a_macro_hit :
  assert property (accept && (hit_onehot != '0) |-> $onehot(
      hit_onehot
  ) && (macro_enable == hit_onehot));
  a_macro_miss :
  assert property (accept && (hit_onehot == '0) |-> macro_enable == '0);
  a_macro_idle :
  assert property (!accept |-> macro_enable == way_write);
  a_macro_disabled :
  assert property (!trace_en |-> macro_enable == '0);

  // Tag state and fill state are written only under the tag clock enable
  a_request_clock :
  assert property (accept |-> tc_clock_en);
  a_state_hold :
  assert property (!tc_clock_en |-> !state_write);

  // The end of a decode block reopens its thread's requests in the next cycle
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_block_done_reopens :
    assert property (
        block_done[t] && !(tresp_valid && !tresp_hit && (tresp_thread == thread_t'(t)))
        |=> !outstanding[t]);
  end

endmodule

bind dsc_tc dsc_tc_chk u_dsc_tc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .treq_valid(treq_valid),
    .treq_thread(treq_thread),
    .treq_ready(treq_ready),
    .accept(accept),
    .way_write(way_write),
    .fill_valid(fill_if.valid),
    .fill_bubble(fill_bubble),
    .fill_ready(fill_if.ready),
    .invalidate(flush_if.invalidate),
    .flush_valid(flush_if.valid),
    .flush_all(flush_if.all),
    .redirect(redirect),
    .repair_due(repair_due),
    .outstanding(outstanding),
    .tresp_valid(tresp_valid),
    .tresp_thread(tresp_thread),
    .tresp_hit(tresp_hit),
    .line_valid(line_if.valid),
    .block_done(line_if.block_done),
    .trace_en(ctrl_if.trace_en),
    .tc_clock_en(ctrl_if.tc_clock_en),
    .macro_enable(macro_enable),
    .hit_onehot(hit_onehot),
    .state_write (look || looked || claimed || fill_drop || f2_touch || accept || f2_valid
        || flush_if.invalidate)
);
