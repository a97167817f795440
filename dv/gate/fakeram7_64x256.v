// =============================================================================
// fakeram7_64x256.v : simulation model of the 64x256 RAM macro
// =============================================================================

// The platform ships no model of the macro. This one follows the dsc_ram
// wrapper: one port, no write mask, and read data that changes only after a
// read, so writes and idle cycles hold it.
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] memory[0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) memory[addr_in] <= wd_in;
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= memory[addr_in];
  end

endmodule
