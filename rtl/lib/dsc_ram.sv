// =============================================================================
// dsc_ram.sv : one-port RAM wrapper
// =============================================================================

module dsc_ram #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro selection
  // ===========================================================================

  // Arrays over 4096 bits go to 64x256 macros in the ASAP7 build
  localparam int MacroDepth = 64;
  localparam int MacroWidth = 256;
  localparam int FlopLimitBits = 4096;

`ifdef DSC_ASAP7
  localparam bit TargetMacros = 1'b1;
`else
  localparam bit TargetMacros = 1'b0;
`endif

  localparam bit UseMacro = TargetMacros && (DEPTH == MacroDepth) && (DEPTH * WIDTH > FlopLimitBits);

  if (UseMacro) begin : g_macro
    localparam int MacroColumns = (WIDTH + MacroWidth - 1) / MacroWidth;

    // Columns of 64x256 macros, the last padded with zeros
    logic [MacroColumns*MacroWidth-1:0] wide_wdata;
    logic [MacroColumns*MacroWidth-1:0] wide_rdata;

    assign wide_wdata = {{(MacroColumns * MacroWidth - WIDTH) {1'b0}}, wdata};
    assign rdata      = wide_rdata[WIDTH-1:0];

    for (genvar column = 0; column < MacroColumns; column++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata[column*MacroWidth+:MacroWidth]),
          .rd_out (wide_rdata[column*MacroWidth+:MacroWidth])
      );
    end

  end else begin : g_model

    // Stop the ASAP7 build on a large array that no macro holds
    if (TargetMacros && DEPTH * WIDTH > FlopLimitBits) begin : g_no_macro
      $error("dsc_ram %0dx%0d is over %0d bits and fits no macro", DEPTH, WIDTH, FlopLimitBits);
    end

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        memory[addr] <= wdata;
      end
    end

    // Read data changes only after a read; writes and idle cycles hold it
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= memory[addr];
      end
    end

  end

endmodule
