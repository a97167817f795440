// =============================================================================
// dsc_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

module dsc_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef DSC_ASAP7

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );

`else

  // Enable latch transparent while the clock is low
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_enable;
    end
  end

  assign gated_clk = clk && enable_latched;

`endif

endmodule
