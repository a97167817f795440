// =============================================================================
// dsc_pkg.sv : shared parameters, types and field layouts
// =============================================================================

package dsc_pkg;

  // ===========================================================================
  // Engine size
  // ===========================================================================

  localparam int NumThreads      = 2;
  localparam int PcWidth         = 39;
  localparam int XlenWidth       = 64;

  // ===========================================================================
  // Sizes of the renamed state
  // ===========================================================================

  // DSC_SMALL is the proofs' size: x1, x2 and f0 over 8 tags of each class,
  // 2 checkpoints a thread, 4 entries a bank and 4 ROB rows
`ifdef DSC_SMALL
  localparam int NumIntArchRegs  = 2;
  localparam int NumFpArchRegs   = 1;
  localparam int ArchIndexWidth  = 2;
  localparam int NumIntPregs     = 8;
  localparam int NumFpPregs      = 8;
  localparam int PregIndexWidth  = 3;
  localparam int CkptsPerThread  = 2;
  localparam int CkptIdWidth     = 1;
  localparam int BankEntries     = 4;
  localparam int PoisonWidth     = 4;
  localparam int PoisonIdWidth   = 2;
  localparam int RobRows         = 4;
  localparam int RobRowWidth     = 2;
`else
  // x1..x31 and f0..f31, each thread owning half of each class
  localparam int NumIntArchRegs  = 31;
  localparam int NumFpArchRegs   = 32;
  localparam int ArchIndexWidth  = 6;
  localparam int NumIntPregs     = 256;
  localparam int NumFpPregs      = 192;
  localparam int PregIndexWidth  = 8;
  localparam int CkptsPerThread  = 16;
  localparam int CkptIdWidth     = 4;
  localparam int BankEntries     = 24;
  localparam int PoisonWidth     = 16;
  localparam int PoisonIdWidth   = 4;
  localparam int RobRows         = 56;
  localparam int RobRowWidth     = 6;
`endif

  localparam int NumArchRegs     = NumIntArchRegs + NumFpArchRegs;
  localparam int IntPregsPerThr  = NumIntPregs / NumThreads;
  localparam int FpPregsPerThr   = NumFpPregs / NumThreads;
  localparam int NumTags         = NumIntPregs + NumFpPregs;

  // Trace cache
  localparam int TcSets          = 64;
  localparam int TcWays          = 4;
  localparam int TcSetWidth      = 6;
  localparam int TcWayWidth      = 2;
  localparam int TraceSlots      = 16;
  localparam int SlotIndexWidth  = 4;
  localparam int TraceMaxBranches = 3;
  localparam int TraceExits      = 4;
  localparam int TraceSegments   = 4;
  localparam int TcSlotBits      = 80;
  localparam int TcHeaderBits    = 256;
  localparam int TcSlotMacros    = 5;
  localparam int TcMacroBits     = 256;
  localparam int TcMacrosPerWay  = TcSlotMacros + 1;
  localparam int TcPcTagWidth    = PcWidth - 1 - TcSetWidth;

  // Uop queue, bundles and the decode path
  localparam int QueueLines      = 2;
  localparam int QueueDepth      = QueueLines * TraceSlots;
  localparam int BundleWidth     = 6;
  localparam int BundleMaxLiveIns = 12;
  localparam int DecodeWidth     = 4;
  localparam int NumSrcs         = 3;

  // Map table ports
  localparam int RatReadPorts    = 12;
  localparam int RatWritePorts   = 6;

  // Reorder buffer
  localparam int RobCols         = 4;
  localparam int RobColWidth     = 2;
  localparam int RobEntries      = RobRows * RobCols;
  localparam int RobIdWidth      = RobRowWidth + RobColWidth;

  // Effective ROB cap of a thread in rows; the ceiling leaves the other
  // thread the floor
  localparam int RobCapFloor     = 3;
  localparam int RobCapCeiling   = RobRows - RobCapFloor;
  localparam int CommitWidth     = 6;
  localparam int WalkWidth       = 6;

  // Per-thread age orders a thread's in-flight uops; it wraps at 2**AgeWidth
  localparam int AgeWidth        = 9;

  // Scheduler
  localparam int NumBanks        = 4;
  localparam int BankIndexWidth  = 5;
  localparam int BankWritePorts  = 6;
  localparam int NumIssuePorts   = 9;
  localparam int NumLateLanes    = 2;
  localparam int NumLsqLanes     = 2;
  localparam int NumLoadPorts    = 2;
  localparam int NumCompLanes    = NumIssuePorts + NumLateLanes + NumLsqLanes;
  localparam int NumWakeBuses    = NumIssuePorts + NumLateLanes;
  localparam int BankShare       = 6;

  // Fixed latencies, select to result
  localparam int LatAlu          = 1;
  localparam int LatMul          = 3;
  localparam int LatLoad         = 3;
  localparam int LatFpu          = 4;
  localparam int LatBranch       = 1;
  localparam int LoadOutcomeLat  = 5;
  localparam int ResolveMinLat   = 4;
  localparam int CompleteMinLat  = 3;
  localparam int LateWakeMinLat  = 7;
  localparam int ReserveDepth    = 8;

  // A cancelled uop is selected again within this many cycles of its operands being ready
  localparam int ReissueBound    = BankEntries - 1;

  // Load-store queue credits per thread
  localparam int LoadCredits     = 24;
  localparam int StoreCredits    = 16;
  localparam int CreditWidth     = 5;

  // Front end ids and address-space context
  localparam int FetchIdWidth    = 8;
  localparam int AsidWidth       = 16;
  localparam int ImmWidth        = 21;
  localparam int OpWidth         = 8;
  localparam int CauseWidth      = 6;

  // ===========================================================================
  // Scalar types
  // ===========================================================================

  typedef logic [0:0] thread_t;
  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [PregIndexWidth-1:0] preg_idx_t;
  typedef logic [RobIdWidth-1:0] rob_id_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [PoisonWidth-1:0] poison_t;
  typedef logic [PoisonIdWidth-1:0] poison_id_t;
  typedef logic [FetchIdWidth-1:0] fetch_id_t;
  typedef logic [CkptIdWidth-1:0] ckpt_id_t;
  typedef logic [SlotIndexWidth-1:0] slot_idx_t;
  typedef logic [ImmWidth-1:0] imm_t;
  typedef logic [OpWidth-1:0] op_t;
  typedef logic [CauseWidth-1:0] cause_t;

  // Architectural register, x0 reads as zero and is never renamed
  typedef struct packed {
    logic       fp;
    logic [4:0] num;
  } areg_t;

  typedef struct packed {
    logic  valid;
    areg_t areg;
  } areg_ref_t;

  // Physical tag: class plus index
  typedef struct packed {
    logic      fp;
    preg_idx_t idx;
  } ptag_t;

  typedef struct packed {
    logic  valid;
    ptag_t tag;
  } ptag_ref_t;

  // Address-space context: translation on, and the ASID when it is
  typedef struct packed {
    logic                 virt;
    logic [AsidWidth-1:0] asid;
  } ctx_t;

  // ===========================================================================
  // Uop format
  // ===========================================================================

  typedef enum logic [3:0] {
    FuAlu   = 4'd0,
    FuMul   = 4'd1,
    FuDiv   = 4'd2,
    FuBr    = 4'd3,
    FuJal   = 4'd4,
    FuJalr  = 4'd5,
    FuLoad  = 4'd6,
    FuStore = 4'd7,
    FuFpu   = 4'd8,
    FuFdiv  = 4'd9,
    FuCsr   = 4'd10,
    FuSys   = 4'd11,
    FuAmo   = 4'd12
  } fu_e;

  // Operations of FuSys that the engine itself acts on
  localparam op_t OpSysFence     = 8'd0;
  localparam op_t OpSysFenceI    = 8'd1;
  localparam op_t OpSysSfenceVma = 8'd2;
  localparam op_t OpSysEcall     = 8'd3;
  localparam op_t OpSysEbreak    = 8'd4;
  localparam op_t OpSysMret      = 8'd5;
  localparam op_t OpSysWfi       = 8'd6;
  localparam op_t OpSysSret      = 8'd7;

  // Immediate: 20 bits sign-extended, shifted left by 12 when upper is set.
  // On FuBr and FuJal the value counts halfwords, so jal reaches 1 MiB.
  typedef struct packed {
    logic        upper;
    logic [19:0] value;
  } uimm_t;

  // Uop as delivered by the decode port and carried to the issue ports
  typedef struct packed {
    pc_t                   pc;
    logic                  rvc;
    fu_e                   fu;
    op_t                   op;
    areg_ref_t [NumSrcs-1:0] src;
    areg_ref_t             dst;
    uimm_t                 imm;
    logic                  pred_taken;
  } uop_t;

  // ===========================================================================
  // Trace line layout
  // ===========================================================================

  typedef enum logic [1:0] {
    SrcNone      = 2'd0,
    SrcLiveIn    = 2'd1,
    SrcLiveFirst = 2'd2,
    SrcLocal     = 2'd3
  } src_kind_e;

  // Live-in: architectural register; local: slot index of the producer
  typedef struct packed {
    src_kind_e  kind;
    logic [5:0] value;
  } tsrc_t;

  // One trace slot, exactly 80 bits
  typedef struct packed {
    logic [1:0]             segment;
    logic [5:0]             offset;
    logic                   rvc;
    fu_e                    fu;
    op_t                    op;
    tsrc_t [NumSrcs-1:0]    src;
    areg_ref_t              dst;
    logic [TraceExits-1:0]  last_writer;
    logic [1:0]             first_uses;
    uimm_t                  imm;
    logic                   pred_taken;
  } tslot_t;

  // Trace header, one macro word
  typedef struct packed {
    logic [4:0]                          count;
    logic [1:0]                          branches;
    slot_idx_t [TraceMaxBranches-1:0]    exit_slot;
    logic [TraceMaxBranches-1:0]         dirs;
    logic                                ends_indirect;
    pc_t [TraceSegments-1:0]             seg_base;
    pc_t                                 next_pc;
    logic [TcHeaderBits-218-1:0]         spare;
  } thead_t;

  typedef struct packed {
    thead_t                  head;
    tslot_t [TraceSlots-1:0] slot;
  } tline_t;

  // Trace tag, held in flops
  typedef struct packed {
    logic                          valid;
    thread_t                       thread;
    logic [TcPcTagWidth-1:0]       pc_tag;
    ctx_t                          ctx;
    logic [1:0]                    branches;
    logic [TraceMaxBranches-1:0]   dirs;
    logic [4:0]                    count;
  } ttag_t;

  // ===========================================================================
  // Rename and issue payloads
  // ===========================================================================

  // Checkpoint reference carried by a control transfer
  typedef struct packed {
    logic     valid;
    ckpt_id_t id;
    logic [1:0] exit;
  } ckpt_ref_t;

  // Renamed uop, R3 to dispatch
  typedef struct packed {
    uop_t                    uop;
    fetch_id_t               fetch_id;
    logic                    trace;
    ptag_ref_t [NumSrcs-1:0] src_tag;
    ptag_ref_t               dst_tag;
    ptag_t                   prev_tag;
    ckpt_ref_t               ckpt;
  } ren_uop_t;

  // Bank steering of a bundle, decoded in rename a cycle ahead of R3. Counts are one-hot.
  // lean counts bank 1's fixed lanes less bank 0's plus the ALU lanes, offset by BundleWidth,
  // and first[k] marks the ALU lanes among the bundle's first k ALU lanes.
  typedef struct packed {
    logic [BundleWidth-1:0]                alu;
    logic [NumBanks-1:0][BundleWidth-1:0]  fixed;
    logic [BundleWidth:0]                  alu_count;
    logic [BundleWidth:0]                  bank0_count;
    logic [BundleWidth:0]                  bank1_count;
    logic [BundleWidth:0]                  shared1;
    logic [2*BundleWidth:0]                lean;
    logic [BundleWidth:0][BundleWidth-1:0] first;
  } steer_t;

  // Issue port payload
  typedef struct packed {
    thread_t                 thread;
    rob_id_t                 rob_id;
    age_t                    age;
    uop_t                    uop;
    fetch_id_t               fetch_id;
    ptag_ref_t [NumSrcs-1:0] src_tag;
    ptag_ref_t               dst_tag;
    ckpt_ref_t               ckpt;
    poison_t                 poison;
    logic                    load_bit_valid;
    poison_id_t              load_bit;
  } issue_t;

  // Completion lane
  typedef struct packed {
    thread_t  thread;
    rob_id_t  rob_id;
    poison_t  poison;
    logic     exception;
    cause_t   cause;
    logic [XlenWidth-1:0] tval;
  } complete_t;

  // Resolution lane, one per thread
  typedef struct packed {
    rob_id_t   rob_id;
    age_t      age;
    poison_t   poison;
    ckpt_ref_t ckpt;
    logic      mispredict;
    logic      taken;
    pc_t       target;
  } resolve_t;

  // Late wakeup lane
  typedef struct packed {
    thread_t thread;
    ptag_t   tag;
    age_t    age;
  } late_wake_t;

  typedef enum logic [1:0] {
    LoadHit      = 2'd0,
    LoadMiss     = 2'd1,
    LoadConflict = 2'd2
  } load_outcome_e;

  // Commit lane
  typedef struct packed {
    rob_id_t   rob_id;
    pc_t       pc;
    areg_ref_t dst;
    ptag_t     tag;
    logic      store;
    logic      load;
  } commit_t;

  // Trap report
  typedef struct packed {
    thread_t              thread;
    pc_t                  pc;
    cause_t               cause;
    logic [XlenWidth-1:0] tval;
  } trap_t;

  // LSQ allocation lane
  typedef struct packed {
    thread_t thread;
    rob_id_t rob_id;
    age_t    age;
    logic    store;
  } lsq_alloc_t;

  // Bundle lane, Q to R1
  typedef struct packed {
    logic                  valid;
    uop_t                  uop;
    fetch_id_t             fetch_id;
    tsrc_t [NumSrcs-1:0]   tsrc;
    slot_idx_t             slot;
    logic                  line;
    logic                  trace_start;
    logic                  trace_end;
    logic [TraceExits-1:0] last_writer;
    logic                  exit_valid;
    logic [1:0]            exit;
    logic                  block_start;
    logic                  block_end;
  } bundle_lane_t;

  // Resources a bundle takes, counted by thread select
  typedef struct packed {
    logic [2:0] uops;
    logic [2:0] int_dsts;
    logic [2:0] fp_dsts;
    logic [2:0] muldiv;
    logic [2:0] control;
    logic [2:0] alu;
    logic [2:0] memory;
    logic [2:0] fpu;
    logic [2:0] loads;
    logic [2:0] stores;
  } bundle_need_t;

  // Speculative or architectural map of one thread
  typedef ptag_t [NumArchRegs-1:0] map_t;

  // Scheduler write, dispatch to a bank
  typedef struct packed {
    issue_t                payload;
    logic [NumSrcs-1:0]    src_ready;
    poison_t [NumSrcs-1:0] src_poison;
  } sched_write_t;

  // ROB entry as written at dispatch
  typedef struct packed {
    rob_id_t   rob_id;
    age_t      age;
    pc_t       pc;
    logic      rvc;
    fu_e       fu;
    op_t       op;
    areg_ref_t dst;
    ptag_ref_t dst_tag;
    ptag_t     prev_tag;
    ckpt_ref_t ckpt;
    logic      trace;
  } rob_write_t;

  // ROB entry state and payload as held. A register writer that completed on
  // a late or LSQ lane (late) is done only once its late wakeup (woken) has
  // also arrived.
  typedef struct packed {
    logic valid;
    logic done;
    logic late;
    logic woken;
    logic exception;
    logic mispredict;
    logic resolved;
    logic needs_resolve;
    logic serial;
    logic fence;
  } rob_state_t;

  typedef struct packed {
    age_t      age;
    pc_t       pc;
    logic      rvc;
    areg_ref_t dst;
    ptag_ref_t dst_tag;
    logic      load;
    logic      store;
    ckpt_ref_t ckpt;
  } rob_payload_t;

  // Free-list heads of one thread
  typedef struct packed {
    logic [7:0] int_ptr;
    logic [7:0] fp_ptr;
  } heads_t;

  // Map write by a walk or the slot record
  typedef struct packed {
    logic  valid;
    areg_t areg;
    ptag_t tag;
  } map_write_t;

  // Dispatched decode-path uop, kept for trace build
  typedef struct packed {
    uop_t      uop;
    rob_id_t   rob_id;
    age_t      age;
    fetch_id_t fetch_id;
    logic      block_start;
    logic      block_end;
  } capture_t;

  // ===========================================================================
  // Scheduler latency classes
  // ===========================================================================

  // Port resources a selected uop reserves: its broadcast and its completion
  typedef enum logic [2:0] {
    LatClassAlu  = 3'd0,
    LatClassMul  = 3'd1,
    LatClassLoad = 3'd2,
    LatClassFpu  = 3'd3,
    LatClassLate = 3'd4
  } lat_class_e;

  localparam int NumLatClasses   = 5;

  // A load hit completes on its LD lane when its poison bit clears
  localparam int CompLatLoad     = LoadOutcomeLat + 1;
  localparam int CompLatFpu      = LatFpu;

  // Entry of a scheduler bank, held from dispatch to release
  localparam int BankPorts       = 3;

  typedef struct packed {
    thread_t                  thread;
    rob_id_t                  rob_id;
    age_t                     age;
    uop_t                     uop;
    fetch_id_t                fetch_id;
    ptag_ref_t [NumSrcs-1:0]  src_tag;
    ptag_ref_t                dst_tag;
    ckpt_ref_t                ckpt;
    logic [BankPorts-1:0]     port_ok;
    logic [NumLatClasses-1:0] lat_onehot;
    lat_class_e               lat;
    logic                     serial;
  } sched_entry_t;

  // ===========================================================================
  // APB registers
  // ===========================================================================

  localparam int ApbAddrWidth    = 12;
  localparam int ApbDataWidth    = 32;

  localparam logic [11:0] RegId          = 12'h000;
  localparam logic [11:0] RegConfig      = 12'h004;
  localparam logic [11:0] RegCtrl        = 12'h010;
  localparam logic [11:0] RegCountCtrl   = 12'h014;
  localparam logic [11:0] RegRobCap0     = 12'h020;
  localparam logic [11:0] RegRobCap1     = 12'h024;
  localparam logic [11:0] RegSchedCap0   = 12'h028;
  localparam logic [11:0] RegSchedCap1   = 12'h02c;
  localparam logic [11:0] RegReplayThr   = 12'h030;
  localparam logic [11:0] RegReplayWin   = 12'h034;
  localparam logic [11:0] RegDecodeHyst  = 12'h038;
  localparam logic [11:0] RegCountBase0  = 12'h100;
  localparam logic [11:0] RegCountBase1  = 12'h200;

  localparam logic [31:0] IdValue        = 32'h4453_4331;

  localparam int CtrlTraceEn     = 0;
  localparam int CtrlThreadEn0   = 1;
  localparam int CtrlThreadEn1   = 2;
  localparam int CtrlPolicyRr    = 4;

  localparam int RobCapReset     = 28;
  localparam int SchedCapReset   = 48;
  localparam int ReplayThrReset  = 16;
  localparam int ReplayWinReset  = 1024;
  localparam int DecodeHystReset = 4;

  // Event counters of 64 bits, per thread, or engine-wide in thread 0's block
  typedef enum logic [3:0] {
    CntCycles       = 4'd0,
    CntRenamed      = 4'd1,
    CntTraceRenamed = 4'd2,
    CntLookups      = 4'd3,
    CntHits         = 4'd4,
    CntMapReads     = 4'd5,
    CntComparators  = 4'd6,
    CntReplays      = 4'd7,
    CntRepairs      = 4'd8,
    CntRepairCycles = 4'd9,
    CntWalks        = 4'd10,
    CntWalkCycles   = 4'd11,
    CntDecodeActive = 4'd12,
    CntCommits      = 4'd13,
    CntBankGated    = 4'd14,
    CntTcEnables    = 4'd15
  } counter_e;

  localparam int NumCounters     = 16;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // a is younger than b within one thread
  function automatic logic age_younger(age_t a, age_t b);
    age_t diff;
    diff = a - b;
    return (diff != '0) && !diff[AgeWidth-1];
  endfunction

  // age is at or younger than from, exactly !age_younger(from, age). The top
  // bit is taken apart from the compare of the others, so the flush squash
  // does not wait on a borrow chain.
  function automatic logic age_at_or_younger(age_t age, age_t from);
    logic below;
    logic same;
    below = age[AgeWidth-2:0] < from[AgeWidth-2:0];
    same  = age[AgeWidth-2:0] == from[AgeWidth-2:0];
    return same || !(age[AgeWidth-1] ^ from[AgeWidth-1] ^ below);
  endfunction

  // Map index: x1..x31 at 0..30, f0..f31 at 31..62
  function automatic logic [ArchIndexWidth-1:0] map_index(areg_t areg);
    return areg.fp ? ArchIndexWidth'(NumIntArchRegs + int'(areg.num))
                   : ArchIndexWidth'(int'(areg.num) - 1);
  endfunction

  // x0 never allocates and reads as zero
  function automatic logic is_renamed(areg_ref_t ref_reg);
    return ref_reg.valid && (ref_reg.areg.fp || ref_reg.areg.num != 5'd0);
  endfunction

  function automatic logic is_serializing(fu_e fu);
    return fu inside {FuCsr, FuSys, FuAmo};
  endfunction

  function automatic logic is_control(fu_e fu);
    return fu inside {FuBr, FuJal, FuJalr};
  endfunction

  function automatic logic is_memory(fu_e fu);
    return fu inside {FuLoad, FuStore, FuAmo};
  endfunction

  function automatic lat_class_e lat_class(fu_e fu);
    lat_class_e lat;
    case (fu)
      FuMul:                lat = LatClassMul;
      FuLoad:               lat = LatClassLoad;
      FuFpu:                lat = LatClassFpu;
      FuDiv, FuFdiv, FuAmo: lat = LatClassLate;
      default:              lat = LatClassAlu;
    endcase
    return lat;
  endfunction

  // Broadcast offset from select, for classes that use the port's bus
  function automatic int bcast_offset(lat_class_e lat);
    int offset;
    case (lat)
      LatClassMul:  offset = LatMul - 1;
      LatClassLoad: offset = LatLoad - 1;
      LatClassFpu:  offset = LatFpu - 1;
      default:      offset = LatAlu - 1;
    endcase
    return offset;
  endfunction

  // Completion offset on the port's own completion lane
  function automatic int comp_offset(lat_class_e lat);
    int offset;
    case (lat)
      LatClassLoad: offset = CompLatLoad;
      LatClassFpu:  offset = CompLatFpu;
      default:      offset = CompleteMinLat;
    endcase
    return offset;
  endfunction

  // Steering classes of a bundle's lanes. Multiplies and divides are fixed to bank 0, control
  // transfers, CSR and FuSys uops to bank 1, memory uops to bank 2 and FP uops to bank 3.
  function automatic steer_t steer_of(logic [BundleWidth-1:0] lane_valid,
                                      fu_e [BundleWidth-1:0] fu);
    steer_t steer;
    int     alu_lanes;
    int     bank0_lanes;
    int     bank1_lanes;
    steer       = '0;
    alu_lanes   = 0;
    bank0_lanes = 0;
    bank1_lanes = 0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      if (lane_valid[lane]) begin
        for (int k = 1; k <= BundleWidth; k++) begin
          if (k > alu_lanes) begin
            steer.first[k][lane] = fu[lane] == FuAlu;
          end
        end
        case (fu[lane])
          FuAlu: begin
            steer.alu[lane] = 1'b1;
            alu_lanes++;
          end
          FuMul, FuDiv: begin
            steer.fixed[0][lane] = 1'b1;
            bank0_lanes++;
          end
          FuBr, FuJal, FuJalr, FuCsr, FuSys: begin
            steer.fixed[1][lane] = 1'b1;
            bank1_lanes++;
          end
          FuLoad, FuStore, FuAmo: steer.fixed[2][lane] = 1'b1;
          FuFpu, FuFdiv:          steer.fixed[3][lane] = 1'b1;
          default:                steer.fixed[1][lane] = 1'b1;
        endcase
      end
    end
    steer.alu_count[alu_lanes]                            = 1'b1;
    steer.bank0_count[bank0_lanes]                        = 1'b1;
    steer.bank1_count[bank1_lanes]                        = 1'b1;
    steer.shared1[bank1_lanes+alu_lanes]                  = 1'b1;
    steer.lean[bank1_lanes-bank0_lanes+alu_lanes+BundleWidth] = 1'b1;
    return steer;
  endfunction

  // Integer, control or FP tag as an index of the ready table
  function automatic logic [8:0] tag_index(ptag_t tag);
    return tag.fp ? 9'(NumIntPregs) + 9'(tag.idx) : 9'(tag.idx);
  endfunction

endpackage
