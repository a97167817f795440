// =============================================================================
// dsc_release_if.sv : commit releases to the free lists
// =============================================================================

interface dsc_release_if;
  import dsc_pkg::*;

  logic                          valid;
  thread_t                       thread;

  // Previous tags pushed at the tail, in commit order
  logic [CommitWidth-1:0]        int_valid;
  ptag_t [CommitWidth-1:0]       int_tag;
  logic [CommitWidth-1:0]        fp_valid;
  ptag_t [CommitWidth-1:0]       fp_tag;

  // Committed allocations, advancing the commit heads
  logic [2:0]                    int_commits;
  logic [2:0]                    fp_commits;

  modport rob(
      output valid,
      output thread,
      output int_valid,
      output int_tag,
      output fp_valid,
      output fp_tag,
      output int_commits,
      output fp_commits
  );

  modport free(
      input valid,
      input thread,
      input int_valid,
      input int_tag,
      input fp_valid,
      input fp_tag,
      input int_commits,
      input fp_commits
  );
endinterface
