// =============================================================================
// dsc_pm_cover.sv : cover points of every APB register
// =============================================================================

module dsc_pm_cover
  import dsc_pkg::*;
(
    input logic                    clk,
    input logic                    presetn,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic                    pslverr
);

  localparam int CounterWords = 2;
  localparam int CounterReads = NumThreads * NumCounters * CounterWords;

  logic       read;
  logic       write;
  logic       counter_read;
  logic [5:0] counter_word;

  assign read = presetn && psel && penable && !pwrite && !pslverr;
  assign write = presetn && psel && penable && pwrite && !pslverr;

  // Thread block, counter and word of a counter read
  assign counter_read = read && paddr[1:0] == 2'b00
      && (paddr[11:8] == RegCountBase0[11:8] || paddr[11:8] == RegCountBase1[11:8]);
  assign counter_word = {paddr[9], paddr[6:2]};

  covergroup cg_apb @(posedge clk);
    cp_reg_read: coverpoint paddr iff (read) {
      bins register[] = {RegId, RegConfig, RegCtrl, RegCountCtrl, RegRobCap0, RegRobCap1,
                         RegSchedCap0, RegSchedCap1, RegReplayThr, RegReplayWin, RegDecodeHyst};
    }
    cp_reg_write: coverpoint paddr iff (write) {
      bins register[] = {RegCtrl, RegCountCtrl, RegRobCap0, RegRobCap1, RegSchedCap0,
                         RegSchedCap1, RegReplayThr, RegReplayWin, RegDecodeHyst};
    }
    cp_counter_read: coverpoint counter_word iff (counter_read) {
      bins word[] = {[0 : CounterReads - 1]};
    }
  endgroup

  cg_apb apb_cover = new();

endmodule

bind dsc_pm dsc_pm_cover u_pm_cover (
    .clk    (clk),
    .presetn(presetn),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pslverr(pslverr)
);
