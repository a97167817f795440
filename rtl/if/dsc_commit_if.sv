// =============================================================================
// dsc_commit_if.sv : commit stream inside the engine
// =============================================================================

interface dsc_commit_if;
  import dsc_pkg::*;

  logic [CommitWidth-1:0]          valid;
  thread_t                         thread;
  commit_t [CommitWidth-1:0]       lane;

  logic                            trap_valid;
  trap_t                           trap;

  modport rob(
      output valid,
      output thread,
      output lane,
      output trap_valid,
      output trap
  );

  modport listen(
      input valid,
      input thread,
      input lane,
      input trap_valid,
      input trap
  );
endinterface
