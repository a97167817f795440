// =============================================================================
// dsc_rat_chk.sv : rename bundle, pipeline and map checks
// =============================================================================

module dsc_rat_chk
  import dsc_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        bundle_valid,
    input thread_t                                     bundle_thread,
    input logic                                        bundle_trace,
    input bundle_lane_t [BundleWidth-1:0]              bundle_lane,
    input logic         [            2:0]              bundle_int_dsts,
    input logic         [            2:0]              bundle_fp_dsts,
    input logic         [ NumThreads-1:0]              hold,
    input logic         [ NumThreads-1:0]              flush_valid,
    input logic                                        r1_go,
    input logic                                        r2_go,
    input logic                                        r2_valid,
    input logic                                        r3_valid,
    input logic                                        rename_valid,
    input logic         [BundleWidth-1:0]              rename_lane_valid,
    input ren_uop_t     [BundleWidth-1:0]              rename_lane,
    input logic         [BundleWidth-1:0][NumSrcs-1:0] src_read,
    input map_t         [ NumThreads-1:0]              map_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Bundle contract of thread select
  // ===========================================================================

  function automatic logic [3:0] dst_count(bundle_lane_t [BundleWidth-1:0] lanes, logic fp);
    logic [3:0] count;
    count = '0;
    for (int l = 0; l < BundleWidth; l++) begin
      if (lanes[l].valid && is_renamed(lanes[l].uop.dst) && lanes[l].uop.dst.areg.fp == fp) begin
        count = count + 4'd1;
      end
    end
    return count;
  endfunction

  function automatic int line_changes(bundle_lane_t [BundleWidth-1:0] lanes);
    int changes;
    changes = 0;
    for (int l = 1; l < BundleWidth; l++) begin
      if (lanes[l].valid && lanes[l-1].valid && lanes[l].line != lanes[l-1].line) begin
        changes++;
      end
    end
    return changes;
  endfunction

  logic [3:0] int_dst_count;
  logic [3:0] fp_dst_count;

  assign int_dst_count = dst_count(bundle_lane, 1'b0);
  assign fp_dst_count  = dst_count(bundle_lane, 1'b1);

  a_dst_counts :
  assert property (bundle_valid |-> int_dst_count == {1'b0, bundle_int_dsts} &&
                                    fp_dst_count == {1'b0, bundle_fp_dsts});

  a_read_ports :
  assert property (r1_go |-> $countones(src_read) <= RatReadPorts);

  a_one_line_boundary :
  assert property (bundle_valid && bundle_trace |-> line_changes(bundle_lane) <= 1);

  a_decode_width :
  assert property (bundle_valid && !bundle_trace |->
                   bundle_lane[BundleWidth-1].valid == 1'b0 && bundle_lane[BundleWidth-2].valid == 1'b0);

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  a_r1_to_r2 :
  assert property (r1_go |=> r2_valid);

  a_r2_to_r3 :
  assert property (r2_go |=> r3_valid);

  a_output_from_r3 :
  assert property (rename_valid |-> r3_valid);

  a_flush_kills_r1 :
  assert property (bundle_valid && (flush_valid[bundle_thread] || hold[bundle_thread]) |-> !r1_go);

  // ===========================================================================
  // Renamed uops
  // ===========================================================================

  function automatic logic classes_match(logic [BundleWidth-1:0] lane_valid,
                                         ren_uop_t [BundleWidth-1:0] lanes);
    for (int l = 0; l < BundleWidth; l++) begin
      if (lane_valid[l] && lanes[l].dst_tag.valid &&
          lanes[l].dst_tag.tag.fp != lanes[l].uop.dst.areg.fp) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_dst_class :
  assert property (rename_valid |-> classes_match(rename_lane_valid, rename_lane));

  // ===========================================================================
  // Map
  // ===========================================================================

  // No tag is mapped twice, and each entry holds a tag of its own class
  function automatic logic map_unique(map_t map);
    for (int i = 0; i < NumArchRegs; i++) begin
      if (map[i].fp != (i >= 31)) begin
        return 1'b0;
      end
      for (int j = i + 1; j < NumArchRegs; j++) begin
        if (map[i] == map[j]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    a_map_unique :
    assert property (map_unique(map_q[t]));
  end

  c_two_lines :
  cover property (bundle_valid && bundle_trace && line_changes(bundle_lane) == 1);

  c_full_bundle :
  cover property (r1_go && bundle_lane[BundleWidth-1].valid);

endmodule

bind dsc_rat dsc_rat_chk u_rat_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .bundle_valid     (bundle.valid),
    .bundle_thread    (bundle.thread),
    .bundle_trace     (bundle.trace),
    .bundle_lane      (bundle.lane),
    .bundle_int_dsts  (bundle.int_dsts),
    .bundle_fp_dsts   (bundle.fp_dsts),
    .hold             (ckpt.hold),
    .flush_valid      (flush.valid),
    .r1_go            (r1_go),
    .r2_go            (r2_go),
    .r2_valid         (r2_valid),
    .r3_valid         (r3_valid),
    .rename_valid     (rename.valid),
    .rename_lane_valid(rename.lane_valid),
    .rename_lane      (rename.lane),
    .src_read         (src_read),
    .map_q            (map_q)
);
