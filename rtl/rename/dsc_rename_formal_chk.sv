// =============================================================================
// dsc_rename_formal_chk.sv : per-thread state held while the thread is quiet
// =============================================================================

module dsc_rename_formal_chk
  import dsc_pkg::*;
#(
    parameter int StateBits = 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [NumThreads-1:0]                    quiet,
    input logic [NumThreads-1:0][StateBits-1:0]     state
);

`ifdef DSC_FORMAL
  logic rst_n_q;
  logic [NumThreads-1:0] quiet_q;
  logic [NumThreads-1:0][StateBits-1:0] state_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    quiet_q <= quiet & {NumThreads{rst_n}};
    state_q <= state;
  end

`ifdef DSC_PROOF_ISOLATION
  for (genvar t = 0; t < NumThreads; t++) begin : g_formal
    always_comb begin
      if (rst_n && rst_n_q) begin
        assert (!quiet_q[t] || state[t] == state_q[t]);
      end
    end
  end
`endif
`else
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_own_thread :
    assert property (quiet[t] |=> $stable(state[t]));
  end
`endif

endmodule
