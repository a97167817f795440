// =============================================================================
// dsc_free_formal_chk.sv : free-list share isolation between threads
// =============================================================================

module dsc_free_formal_chk
  import dsc_pkg::*;
#(
    parameter int ShareBits = $bits(heads_t) + 2 * BundleWidth * $bits(ptag_t) + 16
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     pop,
    input thread_t                                  pop_thread,
    input logic                                     push,
    input thread_t                                  push_thread,
    input logic         [NumThreads-1:0]            flush_valid,
    input logic         [NumThreads-1:0]            flush_all,
    input logic         [NumThreads-1:0]            restore,
    input logic         [NumThreads-1:0][ShareBits-1:0] share
);

  logic [NumThreads-1:0] quiet;

  for (genvar t = 0; t < NumThreads; t++) begin : g_quiet
    assign quiet[t] = !(pop && pop_thread == thread_t'(t)) &&
        !(push && push_thread == thread_t'(t)) && !(flush_valid[t] && flush_all[t]) &&
        !restore[t];
  end

`ifdef DSC_FORMAL
  logic rst_n_q;
  logic [NumThreads-1:0] quiet_q;
  logic [NumThreads-1:0][ShareBits-1:0] share_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    quiet_q <= quiet & {NumThreads{rst_n}};
    share_q <= share;
  end

`ifdef DSC_PROOF_ISOLATION
  for (genvar t = 0; t < NumThreads; t++) begin : g_formal
    always_comb begin
      if (rst_n && rst_n_q) begin
        assert (!quiet_q[t] || share[t] == share_q[t]);
      end
    end
  end
`endif
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_share_own_thread :
    assert property (quiet[t] |=> $stable(share[t]));
  end
`endif

endmodule

// The share is seen at the unit's own outputs: the heads, the tags at each
// head and the free counts
bind dsc_free dsc_free_formal_chk u_formal_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pop        (alloc.pop),
    .pop_thread (alloc.thread),
    .push       (releases.valid),
    .push_thread(releases.thread),
    .flush_valid(flush.valid),
    .flush_all  (flush.all),
    .restore    (heads.restore),
    .share      ({
        {heads.head[1], alloc.int_tag[1], alloc.fp_tag[1], avail.int_free[1], avail.fp_free[1]},
        {heads.head[0], alloc.int_tag[0], alloc.fp_tag[0], avail.int_free[0], avail.fp_free[0]}
    })
);
