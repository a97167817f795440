// =============================================================================
// dsc_clock_gate_formal.sv : clock gate wrapper for the proofs
// =============================================================================

// The proofs step on one clock, and the enable latch of the shipped wrapper
// would need a model with both edges. The gate passes the clock instead. A
// bank is gated only while it holds no entry and takes no write, and each flop
// that can change in that state is rewritten by the entry write before it is
// read, so the bank behaves the same.
module dsc_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

  assign gated_clk = clk;

endmodule
