// =============================================================================
// dsc_pm_chk.sv : register slave and power enable assertions
// =============================================================================

module dsc_pm_chk
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // APB
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [ApbDataWidth-1:0] prdata,
    input logic                    pready,
    input logic                    pslverr,

    // Counters and enables
    input logic                                         freeze,
    input logic                                         clear_counters,
    input logic [NumThreads-1:0][NumCounters-1:0][63:0] count,
    input logic [NumThreads-1:0]                        lookup,
    input logic [NumThreads-1:0]                        hit,
    input logic                                         trace_en,
    input logic [NumThreads-1:0]                        dec_enable,
    input logic                                         tc_clock_en,
    input logic                                         fill_clock_en
);

`ifdef DSC_LITE
  localparam bit Lite = 1'b1;
`else
  localparam bit Lite = 1'b0;
`endif

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // APB
  // ===========================================================================

  // Master side: a setup phase is followed by its access phase, address held
  m_setup_access :
  assume property (disable iff (!presetn) psel && !penable |=> psel && penable);

  m_address_stable :
  assume property (disable iff (!presetn) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_no_wait :
  assert property (disable iff (!presetn) pready);

  a_error_in_access :
  assert property (disable iff (!presetn) pslverr |-> psel && penable);

  // Nothing is accepted while the registers are in reset
  a_idle_in_reset :
  assert property (!presetn |-> !pready && prdata == '0 && !pslverr);

  // ===========================================================================
  // Counters
  // ===========================================================================

  a_frozen :
  assert property (disable iff (!presetn) freeze && !clear_counters |=> $stable(count));

  a_cleared :
  assert property (disable iff (!presetn) clear_counters |=> count == '0);

  // Engine-wide counters live in thread 0's block alone
  a_engine_counters_once :
  assert property (disable iff (!presetn)
      count[1][CntBankGated] == '0 && count[1][CntTcEnables] == '0);

  if (Lite) begin : g_lite
    a_lite_no_way_enables :
    assert property (disable iff (!presetn) count[0][CntTcEnables] == '0);
  end

  // ===========================================================================
  // Power enables
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_miss_wakes :
    assert property (disable iff (!rst_n) lookup[t] && !hit[t] |=> dec_enable[t]);

    a_trace_off_wakes :
    assert property (!trace_en |-> dec_enable[t]);
  end

  // Gated logic must see its synchronous reset
  a_clocks_in_reset :
  assert property (!rst_n |-> (tc_clock_en && fill_clock_en) || Lite);

endmodule

bind dsc_pm dsc_pm_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .freeze        (freeze_q),
    .clear_counters(clear_counters),
    .count         (count_value),
    .lookup        (events.lookup),
    .hit           (events.hit),
    .trace_en      (trace_en_q),
    .dec_enable    (dec_enable),
    .tc_clock_en   (ctrl.tc_clock_en),
    .fill_clock_en (ctrl.fill_clock_en)
);
