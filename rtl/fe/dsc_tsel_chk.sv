// =============================================================================
// dsc_tsel_chk.sv : thread select assertions
// =============================================================================

module dsc_tsel_chk
  import dsc_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            bundle_valid,
    input logic                                            bundle_trace,
    input bundle_lane_t [BundleWidth-1:0]                  bundle_lane,
    input logic         [ NumThreads-1:0]                  take,
    input logic         [ NumThreads-1:0]                  eligible,
    input logic         [ NumThreads-1:0]                  favored,
    input logic         [ NumThreads-1:0]                  rename_hold,
    input logic         [ NumThreads-1:0]                  thread_en,
    input logic         [ NumThreads-1:0]                  clear,
    input logic         [ NumThreads-1:0]                  fits,
    input logic         [ NumThreads-1:0][BundleWidth-1:0] lanes_fit,
    input logic                                            policy_rr,
    input logic         [ NumThreads-1:0]                  line_for,
    input logic         [ NumThreads-1:0][            1:0] lines_free,
    input logic         [ NumThreads-1:0]                  dec_ready,
    input logic         [ NumThreads-1:0]                  repair_q,
    input logic         [ NumThreads-1:0]                  front_for
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic int live_ins(bundle_lane_t [BundleWidth-1:0] lane);
    int count = 0;
    for (int k = 0; k < BundleWidth; k++) begin
      for (int i = 0; i < NumSrcs; i++) begin
        if (lane[k].valid && lane[k].tsrc[i].kind == SrcLiveFirst) count++;
      end
    end
    return count;
  endfunction

  function automatic int line_starts(bundle_lane_t [BundleWidth-1:0] lane);
    int count = 0;
    for (int k = 1; k < BundleWidth; k++) begin
      if (lane[k].valid && lane[k].trace_start) count++;
    end
    return count;
  endfunction

  function automatic logic lanes_packed(bundle_lane_t [BundleWidth-1:0] lane);
    for (int k = 1; k < BundleWidth; k++) begin
      if (lane[k].valid && !lane[k-1].valid) return 1'b0;
    end
    return lane[0].valid;
  endfunction

  // ===========================================================================
  // Bundle shape
  // ===========================================================================

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> dec_ready == '0);

  a_lanes_packed :
  assert property (bundle_valid |-> lanes_packed(bundle_lane));
  a_live_ins :
  assert property (bundle_valid && bundle_trace |-> live_ins(bundle_lane) <= BundleMaxLiveIns);
  a_one_boundary :
  assert property (bundle_valid && bundle_trace |-> line_starts(bundle_lane) <= 1);
  a_decode_group :
  assert property (bundle_valid && !bundle_trace |-> !bundle_lane[DecodeWidth].valid);

  // ===========================================================================
  // Selection
  // ===========================================================================

  a_one_thread :
  assert property ($onehot0(take));

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_hold :
    assert property (take[t] |-> !rename_hold[t] && thread_en[t] && !clear[t] && fits[t]);

    // A thread with work is never passed over for an idle one
    a_work_conserving :
    assert property (eligible[t] |-> take != '0);

    // Round robin serves an eligible thread within two cycles
    a_round_robin :
    assert property (
        policy_rr && eligible[t] && (favored == '0) ##1 policy_rr && eligible[t] && (favored == '0)
        |-> take[t] || $past(
        take[t]
    ));

    // Room for a bundle also covers each of its prefixes, which a repair's cut
    // relies on
    a_prefix_room :
    assert property (((lanes_fit[t] >> 1) & ~lanes_fit[t]) == '0);

    // A line never arrives for a full queue
    a_line_room :
    assert property (line_for[t] && !clear[t] |-> lines_free[t] != 2'd0);

    // Tags after the restore are counted without a bundle of the thread in R1
    a_repair_r1_empty :
    assert property (repair_q[t] |-> !front_for[t])
    else $error("thread %0d has a bundle in R1 in repair cycle 1", t);
  end

endmodule

bind dsc_tsel dsc_tsel_chk u_dsc_tsel_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bundle_valid(bundle_valid),
    .bundle_trace(bundle_trace),
    .bundle_lane (bundle_lane),
    .take        (take),
    .eligible    (eligible),
    .favored     (favored),
    .rename_hold (rename_hold),
    .thread_en   (ctrl_if.thread_en),
    .clear       (line_drop),
    .fits        (fits),
    .lanes_fit   (lanes_fit),
    .policy_rr   (ctrl_if.policy_rr),
    .line_for    (line_for),
    .lines_free  (lines_free),
    .dec_ready   (dec_ready),
    .repair_q    (u_reserve.repair_q),
    .front_for   (u_reserve.front_for)
);
