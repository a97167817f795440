// =============================================================================
// tb_gate_reset.sv : control outputs of the netlist after reset from X
// =============================================================================

module tb_gate_reset;
  import dsc_pkg::*;

  // ===========================================================================
  // Clock and resets
  // ===========================================================================

  // Both resets are synchronous, so one edge with them low is the shortest
  // reset that the specification allows. +reset_cycles=N holds them longer.
  localparam int DefaultResetCycles = 1;
  localparam int CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  always #5 clk = !clk;

  // ===========================================================================
  // Netlist, every other input idle
  // ===========================================================================

  logic [ApbDataWidth-1:0]             prdata;
  logic                                pready;
  logic                                pslverr;
`ifndef DSC_LITE
  logic [NumThreads-1:0]               treq_ready;
  logic                                tresp_valid;
  thread_t                             tresp_thread;
  logic                                tresp_hit;
  logic [1:0]                          tresp_branches;
  logic                                tresp_indirect;
  logic [4:0]                          tresp_count;
  pc_t                                 tresp_next_pc;
  fetch_id_t                           tresp_fetch_id;
  logic                                fill_valid;
  thread_t                             fill_thread;
  pc_t                                 fill_pc;
  ctx_t                                fill_ctx;
  logic [1:0]                          fill_branches;
  logic [TraceMaxBranches-1:0]         fill_dirs;
  logic [4:0]                          fill_count;
  pc_t                                 fill_next_pc;
`endif
  logic [NumThreads-1:0]               dec_ready;
  logic [NumThreads-1:0]               dec_enable;
  logic [NumIssuePorts-1:0]            iss_valid;
  issue_t [NumIssuePorts-1:0]          iss;
  poison_t                             poison_clear;
  poison_t                             poison_cancel;
  logic [BundleWidth-1:0]              lsq_alloc_valid;
  lsq_alloc_t [BundleWidth-1:0]        lsq_alloc;
  logic [CommitWidth-1:0]              commit_valid;
  thread_t                             commit_thread;
  commit_t [CommitWidth-1:0]           commit;
  logic                                trap_valid;
  trap_t                               trap;
  logic [NumThreads-1:0]               flush_valid;
  logic [NumThreads-1:0]               flush_all;
  age_t [NumThreads-1:0]               flush_age;
  pc_t [NumThreads-1:0]                flush_pc;

  dsc_top u_top (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .presetn                (presetn),
      .psel                   (1'b0),
      .penable                (1'b0),
      .pwrite                 (1'b0),
      .paddr                  ('0),
      .pwdata                 ('0),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
`ifndef DSC_LITE
      .treq_valid             (1'b0),
      .treq_thread            ('0),
      .treq_pc                ('0),
      .treq_dirs              ('0),
      .treq_fetch_id          ('0),
      .treq_ctx               ('0),
      .treq_ready             (treq_ready),
      .tresp_valid            (tresp_valid),
      .tresp_thread           (tresp_thread),
      .tresp_hit              (tresp_hit),
      .tresp_branches         (tresp_branches),
      .tresp_indirect         (tresp_indirect),
      .tresp_count            (tresp_count),
      .tresp_next_pc          (tresp_next_pc),
      .tresp_fetch_id         (tresp_fetch_id),
      .fill_valid             (fill_valid),
      .fill_thread            (fill_thread),
      .fill_pc                (fill_pc),
      .fill_ctx               (fill_ctx),
      .fill_branches          (fill_branches),
      .fill_dirs              (fill_dirs),
      .fill_count             (fill_count),
      .fill_next_pc           (fill_next_pc),
`endif
      .dec_valid              ('0),
      .dec_thread             ('0),
      .dec_ctx                ('0),
      .dec_uop                ('0),
      .dec_fetch_id           ('0),
      .dec_block_start        ('0),
      .dec_block_end          ('0),
      .dec_ready              (dec_ready),
      .dec_enable             (dec_enable),
      .iss_valid              (iss_valid),
      .iss                    (iss),
      .poison_clear           (poison_clear),
      .poison_cancel          (poison_cancel),
      .late_valid             ('0),
      .late                   ('0),
      .comp_valid             ('0),
      .comp                   ('0),
      .res_valid              ('0),
      .res                    ('0),
      .ld_resp_valid          ('0),
      .ld_resp                ('0),
      .lsq_alloc_valid        (lsq_alloc_valid),
      .lsq_alloc              (lsq_alloc),
      .lsq_load_credit_return ('0),
      .lsq_store_credit_return('0),
      .commit_valid           (commit_valid),
      .commit_thread          (commit_thread),
      .commit                 (commit),
      .trap_valid             (trap_valid),
      .trap                   (trap),
      .flush_valid            (flush_valid),
      .flush_all              (flush_all),
      .flush_age              (flush_age),
      .flush_pc               (flush_pc)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  // Valids, readies, enables, flushes, poison masks and the APB handshake.
  // Payloads that a valid qualifies may stay unknown and are only counted.
  localparam int NumControls = 14;

  logic [NumControls-1:0][ApbDataWidth-1:0] control;
  string control_name[NumControls] = '{
      "pready", "pslverr", "treq_ready", "tresp_valid", "fill_valid", "dec_ready",
      "dec_enable", "iss_valid", "poison_clear", "poison_cancel", "lsq_alloc_valid",
      "commit_valid", "trap_valid", "flush_valid/flush_all"};

`ifndef DSC_LITE
  wire [NumThreads-1:0] treq_ready_seen = treq_ready;
  wire                  tresp_valid_seen = tresp_valid;
  wire                  fill_valid_seen = fill_valid;
  wire [$bits(tresp_thread)+$bits(tresp_hit)+$bits(tresp_branches)+$bits(tresp_indirect)+
        $bits(tresp_count)+$bits(tresp_next_pc)+$bits(tresp_fetch_id)+$bits(fill_thread)+
        $bits(fill_pc)+$bits(fill_ctx)+$bits(fill_branches)+$bits(fill_dirs)+$bits(fill_count)+
        $bits(fill_next_pc)-1:0] trace_payload = {
    tresp_thread, tresp_hit, tresp_branches, tresp_indirect, tresp_count, tresp_next_pc,
    tresp_fetch_id, fill_thread, fill_pc, fill_ctx, fill_branches, fill_dirs, fill_count,
    fill_next_pc
  };
`else
  wire [NumThreads-1:0] treq_ready_seen = '0;
  wire                  tresp_valid_seen = 1'b0;
  wire                  fill_valid_seen = 1'b0;
  wire [0:0]            trace_payload = 1'b0;
`endif

  // Each control padded with zeros to one word
  assign control[0]  = ApbDataWidth'(pready);
  assign control[1]  = ApbDataWidth'(pslverr);
  assign control[2]  = ApbDataWidth'(treq_ready_seen);
  assign control[3]  = ApbDataWidth'(tresp_valid_seen);
  assign control[4]  = ApbDataWidth'(fill_valid_seen);
  assign control[5]  = ApbDataWidth'(dec_ready);
  assign control[6]  = ApbDataWidth'(dec_enable);
  assign control[7]  = ApbDataWidth'(iss_valid);
  assign control[8]  = ApbDataWidth'(poison_clear);
  assign control[9]  = ApbDataWidth'(poison_cancel);
  assign control[10] = ApbDataWidth'(lsq_alloc_valid);
  assign control[11] = ApbDataWidth'(commit_valid);
  assign control[12] = ApbDataWidth'(trap_valid);
  assign control[13] = ApbDataWidth'({flush_valid, flush_all});

`ifndef DSC_LITE
  localparam int TraceControlBits = NumThreads + 2;
`else
  localparam int TraceControlBits = 0;
`endif
  localparam int ControlBits = 2 + TraceControlBits + 2 * NumThreads + NumIssuePorts +
      2 * PoisonWidth + BundleWidth + CommitWidth + 1 + 2 * NumThreads;

  wire [$bits(prdata)+$bits(iss)+$bits(lsq_alloc)+$bits(commit_thread)+$bits(commit)+
        $bits(trap)+$bits(flush_age)+$bits(flush_pc)-1:0] engine_payload = {
    prdata, iss, lsq_alloc, commit_thread, commit, trap, flush_age, flush_pc
  };

`ifndef DSC_LITE
  localparam int PayloadBits = $bits(engine_payload) + $bits(trace_payload);
`else
  localparam int PayloadBits = $bits(engine_payload);
`endif

  function automatic int unknown_bits(logic [ApbDataWidth-1:0] value);
    int count = 0;
    for (int i = 0; i < ApbDataWidth; i++) begin
      if ($isunknown(value[i])) count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int reset_cycles;
  int unknown_cycles;
  int first_unknown;
  int payload_unknown;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = DefaultResetCycles;
    unknown_cycles = 0;
    first_unknown  = -1;

    // Resets low from time zero, released after their last edge. With
    // +reset_cycles=0 they are released before the first edge, a run in which
    // the check must fail.
    if (reset_cycles > 0) begin
      repeat (reset_cycles) @(posedge clk);
      @(negedge clk);
    end
    rst_n   = 1'b1;
    presetn = 1'b1;

    // Cycle 1 is the first cycle after reset
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      automatic string bad = "";
      #4;
      for (int k = 0; k < NumControls; k++) begin
        automatic int count = unknown_bits(control[k]);
        if (count != 0) bad = $sformatf("%s %s (%0d bits)", bad, control_name[k], count);
      end
      if (bad != "") begin
        unknown_cycles++;
        if (first_unknown < 0) first_unknown = cycle;
        if (unknown_cycles <= 5) $display("cycle %0d after reset: unknown%s", cycle, bad);
      end
      if (cycle == 1 || cycle == CheckCycles) begin
        payload_unknown = 0;
        foreach (engine_payload[i]) if ($isunknown(engine_payload[i])) payload_unknown++;
        foreach (trace_payload[i]) if ($isunknown(trace_payload[i])) payload_unknown++;
        $display("cycle %0d after reset: %0d of %0d payload bits unknown", cycle, payload_unknown,
                 PayloadBits);
      end
      @(negedge clk);
    end

    $display("reset held %0d cycles; %0d control bits checked in each of %0d cycles", reset_cycles,
             ControlBits, CheckCycles);
    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset, first in cycle %0d",
             unknown_cycles, CheckCycles, first_unknown);
    end else begin
      $display("PASS every control output known from the first cycle after reset");
    end
    $finish;
  end

endmodule
