// =============================================================================
// dsc_rat_formal_chk.sv : speculative map isolation between threads
// =============================================================================

// A thread's map is written only by its own bundle, flush, restore or walk
bind dsc_rat dsc_rename_formal_chk #(
    .StateBits($bits(dsc_pkg::map_t))
) u_formal_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .quiet({
        !(bundle.valid && bundle.thread == 1'b1) && !flush.valid[1] && !ckpt.restore[1] &&
            !(ckpt.walk && ckpt.walk_thread == 1'b1),
        !(bundle.valid && bundle.thread == 1'b0) && !flush.valid[0] && !ckpt.restore[0] &&
            !(ckpt.walk && ckpt.walk_thread == 1'b0)
    }),
    .state(map_q)
);
