// =============================================================================
// dsc_free_formal_chk.sv : free-list share isolation between threads
// =============================================================================

// A thread's share, seen at the unit's own outputs (heads, the tags at each
// head and the free counts), changes only with its own pop, release, full
// flush or head restore
bind dsc_free dsc_rename_formal_chk #(
    .StateBits($bits(dsc_pkg::heads_t) + 2 * dsc_pkg::BundleWidth * $bits(dsc_pkg::ptag_t) + 16)
) u_formal_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .quiet({
        !(alloc.pop && alloc.thread == 1'b1) && !(releases.valid && releases.thread == 1'b1) &&
            !(flush.valid[1] && flush.all[1]) && !heads.restore[1],
        !(alloc.pop && alloc.thread == 1'b0) && !(releases.valid && releases.thread == 1'b0) &&
            !(flush.valid[0] && flush.all[0]) && !heads.restore[0]
    }),
    .state({
        {heads.head[1], alloc.int_tag[1], alloc.fp_tag[1], avail.int_free[1], avail.fp_free[1]},
        {heads.head[0], alloc.int_tag[0], alloc.fp_tag[0], avail.int_free[0], avail.fp_free[0]}
    })
);
