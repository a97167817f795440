// =============================================================================
// dsc_rat_formal_chk.sv : speculative map isolation between threads
// =============================================================================

module dsc_rat_formal_chk
  import dsc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             bundle_valid,
    input thread_t                          bundle_thread,
    input logic                [NumThreads-1:0] flush_valid,
    input logic                [NumThreads-1:0] restore,
    input logic                             walk,
    input thread_t                          walk_thread,
    input map_t                [NumThreads-1:0] map
);

  logic [NumThreads-1:0] quiet;

  for (genvar t = 0; t < NumThreads; t++) begin : g_quiet
    assign quiet[t] = !(bundle_valid && bundle_thread == thread_t'(t)) && !flush_valid[t] &&
        !restore[t] && !(walk && walk_thread == thread_t'(t));
  end

`ifdef DSC_FORMAL
  logic rst_n_q;
  logic [NumThreads-1:0] quiet_q;
  map_t [NumThreads-1:0] map_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    quiet_q <= quiet & {NumThreads{rst_n}};
    map_q   <= map;
  end

`ifdef DSC_PROOF_ISOLATION
  for (genvar t = 0; t < NumThreads; t++) begin : g_formal
    always_comb begin
      if (rst_n && rst_n_q) begin
        assert (!quiet_q[t] || map[t] == map_q[t]);
      end
    end
  end
`endif
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_map_own_thread :
    assert property (quiet[t] |=> $stable(map[t]));
  end
`endif

endmodule

bind dsc_rat dsc_rat_formal_chk u_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bundle_valid (bundle.valid),
    .bundle_thread(bundle.thread),
    .flush_valid  (flush.valid),
    .restore      (ckpt.restore),
    .walk         (ckpt.walk),
    .walk_thread  (ckpt.walk_thread),
    .map          (map_q)
);
