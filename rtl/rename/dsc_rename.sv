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
