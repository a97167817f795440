// =============================================================================
// dsc_formal_start.sv : reset in the first cycle of a proof
// =============================================================================

module dsc_formal_start (
    input  logic clk,
    input  logic rst_n,
    output logic start
);

  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  assign start = start_q;

  m_reset_start :
  assume property (@(posedge clk) !start_q || !rst_n);

endmodule
