// =============================================================================
// dsc_rename.sv : rename block, map, free lists and checkpoints
// =============================================================================

module dsc_rename
  import dsc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          dsc_bundle_if.rename  bundle,
          dsc_rename_if.rat     rename,
          dsc_release_if.free   releases,
          dsc_flush_if.unit     flush,
          dsc_resolve_if.repair resolve,
          dsc_walk_if.ckpt      walk,
          dsc_avail_if.free     avail,
          dsc_event_if.rat      map_events,
          dsc_event_if.ckpt     ckpt_events,
    // Threads whose rename waits for a repair
    output logic [NumThreads-1:0] hold
);

  // ===========================================================================
  // Links inside the block
  // ===========================================================================

  dsc_alloc_if alloc_link ();
  dsc_ckpt_if ckpt_link ();
  dsc_head_if head_link ();

  assign hold = ckpt_link.hold;

  // ===========================================================================
  // Units
  // ===========================================================================

  dsc_rat u_rat (
      .clk   (clk),
      .rst_n (rst_n),
      .bundle(bundle),
      .rename(rename),
      .alloc (alloc_link),
      .ckpt  (ckpt_link),
      .flush (flush),
      .events(map_events)
  );

  dsc_free u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc_link),
      .releases(releases),
      .heads   (head_link),
      .flush   (flush),
      .avail   (avail)
  );

  // ===========================================================================
  // Bundle ahead of dispatch
  // ===========================================================================

  // Dispatch steers a bundle to the banks in its R3 cycle, so the lanes' steering classes are
  // decoded here and registered beside R2, with the same squash as R1 and R2
  logic                   ahead_valid_q;
  thread_t                ahead_thread_q;
  steer_t                 ahead_steer_q;
  logic                   enter;
  logic [BundleWidth-1:0] enter_lane;
  fu_e  [BundleWidth-1:0] enter_fu;

  assign enter = rst_n && bundle.valid && !flush.valid[bundle.thread]
      && !ckpt_link.hold[bundle.thread];

  always_comb begin
    for (int l = 0; l < BundleWidth; l++) begin
      enter_lane[l] = bundle.lane[l].valid;
      enter_fu[l]   = bundle.lane[l].uop.fu;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_valid_q <= 1'b0;
    end else begin
      ahead_valid_q <= enter;
    end
  end

  always_ff @(posedge clk) begin
    if (enter) begin
      ahead_thread_q <= bundle.thread;
    end
  end

  // The counts stay one-hot in every cycle, because the banks pick their places by them
  // whether or not a bundle is announced, so reset leaves an empty bundle's steering
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_steer_q <= steer_of('0, '{default: FuAlu});
    end else if (enter) begin
      ahead_steer_q <= steer_of(enter_lane, enter_fu);
    end
  end

  // The announcement only steers the banks' places and rooms, whose registers reset
  // clears, so it takes the flush without the reset's to keep rst_n off the steering path
  assign rename.next_valid = ahead_valid_q && !flush.squash[ahead_thread_q]
      && !ckpt_link.hold[ahead_thread_q];
  assign rename.next_thread = ahead_thread_q;
  assign rename.next_steer = ahead_steer_q;

  dsc_ckpt u_ckpt (
      .clk    (clk),
      .rst_n  (rst_n),
      .bundle (bundle),
      .ckpt   (ckpt_link),
      .heads  (head_link),
      .resolve(resolve),
      .flush  (flush),
      .walk   (walk),
      .events (ckpt_events)
  );

endmodule
