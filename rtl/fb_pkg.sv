// Build selection, sizes, opcodes, flits and inter-unit records of the slice.
package fb_pkg;

  // BUILD
  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } fb_build_e;

`ifdef FB_BUILD_SMALL
  localparam fb_build_e Build = BUILD_SMALL;
`else
  localparam fb_build_e Build = BUILD_LARGE;
`endif

  localparam bit IsLarge = (Build == BUILD_LARGE);

  // SIZES
  localparam int unsigned NumAgents = IsLarge ? 64 : 16;
  localparam int unsigned AgentW = IsLarge ? 6 : 4;
  localparam int unsigned SfWays = IsLarge ? 16 : 8;
  localparam int unsigned WayW = IsLarge ? 4 : 3;
  localparam int unsigned SfSets = 2048;
  localparam int unsigned SetW = 11;
  localparam int unsigned NumPipes = 2;
  localparam int unsigned BanksPerPipe = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned SetsPerBank = 256;
  localparam int unsigned BankRowW = 8;
  localparam int unsigned PlruW = SfWays - 1;

  localparam int unsigned TrkEntries = IsLarge ? 96 : 48;
  localparam int unsigned BiEntries = 16;
  localparam int unsigned BiW = 4;
  localparam int unsigned NumSlots = TrkEntries + BiEntries;
  localparam int unsigned SlotW = 7;
  localparam int unsigned BufRows = IsLarge ? 64 : 32;  // lines per data buffer bank pair

  localparam int unsigned PaW = 48;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LineW = PaW - LineOffW;  // 42
  localparam int unsigned TagW = LineW - SetW;  // 31
  localparam int unsigned DataW = 256;
  localparam int unsigned BeW = DataW / 8;
  localparam int unsigned FlitsPerLine = 2;
  localparam int unsigned TxnW = 8;
  localparam int unsigned NumClasses = 4;
  localparam int unsigned ClassW = 2;
  localparam int unsigned TrkCountW = 7;

  // Link credits granted by the slice on its input channels after initialization
  localparam int unsigned ReqCredits = 8;
  localparam int unsigned RspInCredits = 8;
  localparam int unsigned DatInCredits = 8;
  localparam int unsigned OutCreditMax = 15;
  localparam int unsigned CreditW = 4;

  // AXI4 master
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned AxiAddrW = PaW;
  localparam int unsigned AxiDataW = DataW;
  localparam int unsigned AxiStrbW = DataW / 8;
  localparam int unsigned WriteTableEntries = 128;
  localparam int unsigned WriteTableW = 7;

  // APB4 slave
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // DIRECTORY ENTRY
  localparam int unsigned SharerW = IsLarge ? 29 : 16;
  localparam int unsigned NumPointers = 4;
  localparam int unsigned CoarseGroups = 16;
  localparam int unsigned GroupSize = NumAgents / CoarseGroups;
  localparam int unsigned MigW = 4;
  localparam int unsigned DirTagDataW = TagW + 3;  // 34
  localparam int unsigned DirBodyDataW = AgentW + SharerW + MigW;  // 39 Large, 24 Small
  localparam int unsigned DirTagCheckW = 7;
  localparam int unsigned DirBodyCheckW = IsLarge ? 7 : 6;
  localparam int unsigned DirTagCodeW = DirTagDataW + DirTagCheckW;
  localparam int unsigned DirBodyCodeW = DirBodyDataW + DirBodyCheckW;
  localparam int unsigned SfRowW = 128;  // macro row, one entry per row
  localparam int unsigned PlruRowW = 32;  // PLRU state and three tag-lost copies

  typedef logic [AgentW-1:0] agent_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [TxnW-1:0] txn_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [PaW-1:0] paddr_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [SfWays-1:0] way_mask_t;
  typedef logic [NumAgents-1:0] agent_mask_t;
  typedef logic [ClassW-1:0] class_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [BeW-1:0] be_t;
  typedef logic [PlruW-1:0] plru_t;
  typedef logic [SharerW-1:0] sharer_t;

  typedef enum logic [2:0] {
    DIR_I  = 3'd0,  // entry free
    DIR_SC = 3'd1,  // clean sharers, memory current
    DIR_SD = 3'd2,  // owner that may be dirty, plus sharers
    DIR_UX = 3'd3,  // one unique owner, E or M
    DIR_SA = 3'd4,  // shared by all after an uncorrectable body error
    DIR_SCU = 3'd5  // SC entry of a remote line whose socket holds it unique
  } dir_state_e;

  // Migratory fields of an entry
  typedef struct packed {
    logic [1:0] counter;
    logic dirty_read;
    logic mig_grant;
  } mig_t;

  typedef struct packed {
    tag_t tag;
    dir_state_e state;
  } dir_tag_t;

  typedef struct packed {
    agent_t owner;
    sharer_t sharers;
    mig_t mig;
  } dir_body_t;

  typedef struct packed {
    dir_tag_t tag;
    dir_body_t body;
  } dir_entry_t;

  // Large sharer field: mode 0 holds up to four pointers, mode 1 the coarse vector
  typedef struct packed {
    logic coarse;
    logic [NumPointers-1:0] ptr_valid;
    logic [NumPointers*6-1:0] payload;  // four 6-bit pointers or 16 group bits in [15:0]
  } sharer_large_t;

  // AGENT LINE STATES (also the state carried in responses)
  typedef enum logic [2:0] {
    ST_I = 3'd0,
    ST_S = 3'd1,
    ST_E = 3'd2,
    ST_M = 3'd3,
    ST_O = 3'd4
  } line_state_e;

  // REQUEST CHANNEL
  typedef enum logic [3:0] {
    REQ_READ_SHARED     = 4'd0,
    REQ_READ_UNIQUE     = 4'd1,
    REQ_UPGRADE         = 4'd2,
    REQ_EVICT_CLEAN     = 4'd3,
    REQ_EVICT_DIRTY     = 4'd4,
    REQ_READ_ONCE       = 4'd5,
    REQ_WRITE_UNIQUE_FULL = 4'd6,
    REQ_WRITE_UNIQUE_PTL  = 4'd7,
    REQ_CLEAN_SHARED    = 4'd8,
    REQ_CLEAN_INVALID   = 4'd9,
    REQ_READ_EXCL       = 4'd10,
    REQ_STORE_EXCL      = 4'd11,
    REQ_ATOMIC          = 4'd12,
    REQ_STASH_ONCE_SHARED = 4'd13,
    REQ_STASH_ONCE_UNIQUE = 4'd14,
    REQ_WRITE_CLEAN     = 4'd15
  } req_op_e;

  // A stash target field is wide enough for the Large build in both builds, so that the Small
  // build can see a target outside its agents
  localparam int unsigned StashTgtW = 6;
  typedef logic [StashTgtW-1:0] stash_tgt_t;

  typedef enum logic [2:0] {
    ATOMIC_ADD  = 3'd0,
    ATOMIC_SWAP = 3'd1,
    ATOMIC_CAS  = 3'd2,
    ATOMIC_SMIN = 3'd3,
    ATOMIC_SMAX = 3'd4,
    ATOMIC_UMIN = 3'd5,
    ATOMIC_UMAX = 3'd6
  } atomic_op_e;

  typedef struct packed {
    req_op_e opcode;
    agent_t src;
    txn_t txn_id;
    paddr_t addr;
    class_t qos;
    logic allow_retry;  // clear on a resend that uses a granted credit
    atomic_op_e atomic_op;
    logic atomic_dword;  // 64-bit operand when set, 32-bit otherwise
    logic stash;  // write stash, or set on a StashOnce
    stash_tgt_t stash_tgt;  // agent that the line is offered to
  } fb_req_flit_t;

  // SNOOP CHANNEL
  typedef enum logic [3:0] {
    SNP_SHARED         = 4'd0,  // keep a shared copy, dirty data to the home
    SNP_UNIQUE         = 4'd1,  // invalidate, dirty data to the home
    SNP_CLEAN_INVALID  = 4'd2,  // invalidate, dirty data to the home, back-invalidation
    SNP_SHARED_FWD     = 4'd3,  // forward a shared copy to the requester
    SNP_UNIQUE_FWD     = 4'd4,  // forward the line unique to the requester, keep nothing
    SNP_UNIQUE_FWD_CLEAN = 4'd5,  // forward clean unique, dirty data to the home (migratory)
    SNP_CLEAN_SHARED   = 4'd6,  // keep the line, dirty data to the home
    SNP_STASH_SHARED   = 4'd7,  // stash offer, line granted S or E on accept
    SNP_STASH_UNIQUE   = 4'd8   // stash offer, line granted E or M on accept
  } snp_op_e;

  typedef struct packed {
    snp_op_e opcode;
    agent_t tgt;
    slot_t slot;
    line_t line;
    agent_t fwd_agent;
    txn_t fwd_txn_id;
  } fb_snp_flit_t;

  // RESPONSE CHANNELS (one flit type for both directions)
  typedef enum logic [3:0] {
    RSP_COMP          = 4'd0,  // home: done, no data
    RSP_COMP_DBID     = 4'd1,  // home: send write, eviction or operand data to slot
    RSP_RETRY_ACK     = 4'd2,  // home: request refused, wait for a credit grant
    RSP_CREDIT_GRANT  = 4'd3,  // home: resend one retried request of this class
    RSP_EXCL_FAIL     = 4'd4,  // home: StoreExcl failed, nothing changed
    RSP_SNP_RESP      = 4'd8,  // agent: snoop answered, no data
    RSP_SNP_RESP_FWDED = 4'd9,  // agent: snoop answered, data forwarded to requester
    RSP_COMP_ACK      = 4'd10,  // agent: requester or stash target received its grant
    RSP_STASH_ACCEPT  = 4'd11,  // agent: stash offer taken, send the line
    RSP_STASH_DECLINE = 4'd12   // agent: stash offer refused
  } rsp_op_e;

  typedef struct packed {
    rsp_op_e opcode;
    agent_t src;
    agent_t tgt;
    txn_t txn_id;
    slot_t slot;
    line_state_e state;  // granted state, or state kept after a snoop
    line_state_e fwd_state;  // state passed to the requester on a forward
    class_t qos;
    logic err;
  } fb_rsp_flit_t;

  // DATA CHANNELS (one flit type for both directions and agent-to-agent forwards)
  typedef enum logic [2:0] {
    DAT_COMP_DATA    = 3'd0,  // grant with data, from the home or forwarded by an owner
    DAT_WRITE_DATA   = 3'd1,  // agent: write-unique data
    DAT_EVICT_DATA   = 3'd2,  // agent: dirty eviction data
    DAT_SNP_RESP_DATA = 3'd3,  // agent: snoop response with data to the home
    DAT_ATOMIC_DATA  = 3'd4,  // agent: atomic operand (CAS: compare value at the address, swap value just above)
    DAT_ATOMIC_RESULT = 3'd5  // home: old value of a far atomic
  } dat_op_e;

  typedef struct packed {
    dat_op_e opcode;
    agent_t src;
    agent_t tgt;
    txn_t txn_id;
    slot_t slot;
    logic flit_idx;
    line_state_e state;
    line_state_e fwd_state;
    logic err;
    be_t be;
    data_t data;
  } fb_dat_flit_t;

  // ADDRESS MAP AND LINK
  localparam int unsigned NumMapRanges = 8;
  localparam int unsigned MapUnitW = 20;  // ranges in 1 MiB units
  localparam int unsigned MapAddrW = PaW - MapUnitW;  // address bits [47:20]
  localparam int unsigned GwReserveW = 5;
  localparam int unsigned GwReserveMin = 2;
  localparam int unsigned GwReserveMax = 16;
  localparam int unsigned LinkSnoopEntries = 4;
  typedef logic [MapAddrW-1:0] map_addr_t;
  typedef logic [MapAddrW:0] map_limit_t;

  // The limit is base plus size, formed at the commit so that a decode compares only. The shadow
  // copy leaves it 0.
  typedef struct packed {
    logic enable;
    map_addr_t base;
    map_addr_t size;
    map_limit_t limit;
  } map_range_t;

  typedef struct packed {
    logic enable;
    agent_t link_agent_id;
    agent_t gateway_id;
    logic [GwReserveW-1:0] gw_reserve;
  } link_cfg_t;

  // CONFIGURATION
  typedef struct packed {
    way_mask_t way_enable;
    agent_mask_t agent_online;
    logic migratory_enable;
    logic [1:0] migratory_threshold;  // 1 to 3
    logic [NumClasses-1:0][TrkCountW-1:0] class_reserve;
    logic [3:0] sweep_share;  // one sweep slot in every N cycles while lookups wait
    logic speculation_enable;
    agent_mask_t stash_enable;  // agents that may be offered a stash
    link_cfg_t link;
    map_range_t [NumMapRanges-1:0] map;
  } fb_cfg_t;

  // Reset values of the configuration
  function automatic fb_cfg_t cfg_default();
    fb_cfg_t cfg;
    cfg = '0;
    cfg.way_enable = '1;
    cfg.agent_online = '1;
    cfg.migratory_enable = 1'b0;
    cfg.migratory_threshold = 2'd2;
    cfg.class_reserve = '0;
    cfg.sweep_share = 4'd3;
    cfg.speculation_enable = 1'b1;
    cfg.stash_enable = '1;
    cfg.link.gw_reserve = GwReserveW'(4);
    return cfg;
  endfunction

  // Reconfiguration work handed to the sweep engine
  typedef struct packed {
    way_mask_t drain_ways;
    way_mask_t init_ways;
    agent_mask_t offline_agents;
  } sweep_cmd_t;

  // ERROR EVENTS
  typedef enum logic [3:0] {
    ERR_NONE           = 4'd0,
    ERR_REQ_OFFLINE    = 4'd1,
    ERR_REQ_MALFORMED  = 4'd2,
    ERR_CREDIT_OVERRUN = 4'd3,
    ERR_UNEXPECTED_MSG = 4'd4,
    ERR_ECC_CORRECTED  = 4'd5,
    ERR_ECC_BODY_UNCORR = 4'd6,
    ERR_ECC_TAG_UNCORR = 4'd7,
    ERR_AXI_READ       = 4'd8,
    ERR_AXI_WRITE      = 4'd9,
    ERR_OFFLINE_TAG_LOST = 4'd10,  // agent offline done while a set was tag-lost
    ERR_LINK_DISABLED  = 4'd11,
    ERR_LINK_MAP       = 4'd12,
    ERR_LINK_UNEXPECTED = 4'd13,
    ERR_LINK_ERR_RESP  = 4'd14
  } err_code_e;

  localparam int unsigned ErrExtraW = WayW;  // an SF lookup finds up to one event per way

  typedef struct packed {
    logic valid;
    err_code_e code;
    logic fatal;
    logic irq;
    agent_t agent;
    line_t line;
    set_t set;
    way_t way;
    logic [ErrExtraW-1:0] extra;  // further events of the source in this cycle, not reported
  } err_event_t;

  localparam int unsigned NumErrSources = 7;  // ingress, tracker, snoop, pipe 0, pipe 1, mem_if, databuf

  // PERFORMANCE EVENTS
  localparam int unsigned NumPerfEvents = 31;
  typedef enum int unsigned {
    PERF_REQ_ACCEPTED   = 0,
    PERF_RETRY          = 1,
    PERF_SF_HIT         = 2,
    PERF_SF_MISS        = 3,
    PERF_SNP_SENT       = 4,
    PERF_FWD_SNP        = 5,
    PERF_SPEC_READ      = 6,
    PERF_SPEC_CANCEL    = 7,
    PERF_AXI_READ       = 8,
    PERF_AXI_WRITE      = 9,
    PERF_BACKINV        = 10,
    PERF_MIG_GRANT      = 11,
    PERF_MIG_DECAY      = 12,
    PERF_REPLAY         = 13,
    PERF_ATOMIC         = 14,
    PERF_ECC_CORRECTED  = 15,
    PERF_DRAIN_MOVED    = 16,
    PERF_DRAIN_BACKINV  = 17,
    PERF_STASH_OFFER    = 18,
    PERF_STASH_ACCEPT   = 19,
    PERF_STASH_DECLINE  = 20,
    PERF_STASH_DROP     = 21,
    PERF_LINK_READ      = 22,
    PERF_LINK_UPGRADE   = 23,
    PERF_LINK_WRITEBACK = 24,
    PERF_LINK_EVICT_CLEAN = 25,
    PERF_LINK_FORWARD   = 26,
    PERF_LINK_RETRY     = 27,
    PERF_LINK_SNOOP     = 28,
    PERF_LINK_READ_CYCLES = 29,
    PERF_STASH_DROP_REMOTE = 30
  } perf_event_e;
  typedef logic [NumPerfEvents-1:0] perf_vec_t;

  // ==========================================================================
  // INTER-UNIT RECORDS
  // ==========================================================================

  // Decoded request, ingress to tracker
  typedef struct packed {
    req_op_e opcode;
    agent_t src;
    txn_t txn_id;
    line_t line;
    logic [LineOffW-1:0] offset;
    class_t qos;
    atomic_op_e atomic_op;
    logic atomic_dword;
    logic stash;  // write stash or StashOnce
    agent_t stash_tgt;  // checked against the build's agents at ingress
    logic stash_enabled;  // the target's stash enable bit at admission
    logic remote;  // the address map made the line remote at admission
    // A link snoop carries fwd_agent and fwd_txn_id of its flit in src and txn_id
    logic link_snoop;
    snp_op_e lsnp_op;
  } req_info_t;

  // Marks of an admitted request, kept by its tracker entry and returned when the entry frees
  typedef struct packed {
    logic gateway;  // request of the gateway while the link is enabled
    logic writeback;  // EvictClean, EvictDirty or WriteClean
  } admit_mark_t;

  // Pipe operation kinds
  typedef enum logic [2:0] {
    PIPE_LOOKUP    = 3'd0,  // first pass of a tracker transaction
    PIPE_COMPLETE  = 3'd1,  // completion pass after snoop responses
    PIPE_SWEEP     = 3'd2,  // drain, offline removal or way initialization of one set
    PIPE_INIT      = 3'd3,  // SF initialization after reset
    PIPE_BI_RETIRE = 3'd4   // deferred broadcast of an SA entry whose transaction completed
  } pipe_kind_e;

  // Summary of snoop responses for a slot
  typedef struct packed {
    logic data_to_home;  // at least one response carried data to the home
    logic dirty;  // owner was dirty: data to the home, forwarded M, or kept O
    logic dirty_data;  // snoop data with a byte enable is in the slot
    logic forwarded;  // the owner forwarded the line to the requester
    line_state_e owner_kept;  // state the owner or target kept
    logic [AgentW:0] count;  // responses received
    logic stash_answered;  // the stash target accepted or declined, or its offer was not sent
    logic stash_accept;  // the stash target accepted
  } snp_summary_t;

  // Operation into a pipe, from the tracker (lookup, completion) or the sweep engine
  typedef struct packed {
    pipe_kind_e kind;
    slot_t slot;
    req_info_t req;
    way_t way;  // completion pass: way recorded at the first pass
    snp_summary_t snp;  // completion pass: what the snoops found
    sweep_cmd_t sweep;  // sweep operation: work for this set
    way_mask_t sweep_done_ways;  // sweep operation: ways already handled in this set
    logic stash_read_err;  // offer pass: a WriteUniquePtl stash got its old line from memory with an error
    logic link_answered;  // lookup after link first: the link data is in the slot
    line_state_e link_grant;  // socket state granted by that answer, I for ReadOnce data
  } pipe_op_t;

  typedef enum logic [1:0] {
    REPLAY_NONE     = 2'd0,
    REPLAY_HIT_VICTIMIZED = 2'd1,
    REPLAY_ALL_BUSY = 2'd2,
    REPLAY_NO_BI    = 2'd3
  } replay_e;

  // What the tracker must do for a transaction, decided at P4
  typedef enum logic [2:0] {
    DATA_NONE      = 3'd0,  // no data to the requester
    DATA_MEMORY    = 3'd1,  // from memory: use the speculative read or issue one
    DATA_FORWARD   = 3'd2,  // owner forwards directly, cancel the speculative read
    DATA_HOME_AFTER_SNOOP = 3'd3,  // from the slot once snoop data or memory data is in
    DATA_FROM_REQUESTER = 3'd4  // send DBID and take data from the requester
  } data_src_e;

  typedef struct packed {
    slot_t slot;
    pipe_kind_e kind;
    replay_e replay;
    logic hit;
    way_t way;
    dir_state_e prior_state;
    data_src_e data_src;
    logic snoop_sent;  // fb_snoop got a job for this slot
    logic snoop_requester;  // requester itself is among the snoop targets
    logic need_comp_pass;
    logic need_comp_ack;
    logic cancel_spec;
    logic write_memory;  // write the slot to memory when data is complete
    logic strobed_write;  // partial write with byte strobes, no merge
    rsp_op_e rsp_op;  // RSP_COMP, RSP_COMP_DBID, RSP_EXCL_FAIL, or RSP_COMP with data on DAT
    line_state_e grant;  // state granted to the requester
    logic rsp_err;
    logic wait_backinv;  // victim compare hit: wait for back-invalidation and look up again
    logic tag_lost_set;
    logic stash_offer;  // the stash offer goes to fb_snoop with this pass
    logic stash_after_snoops;  // the offer follows from a completion pass once the snoops are in
    logic stash_drop;  // stash dropped at this pass, the base request goes on alone
    line_state_e stash_grant;  // state the stash target gets if it accepts
    // Remote lines. write_memory of a remote line is a link WriteClean, or rides on the socket's
    // EvictDirty when socket_evict is set.
    logic link_req;  // link first: send link_op, nothing else decided or written
    req_op_e link_op;  // ReadShared, ReadUnique, Upgrade or ReadOnce
    logic socket_evict;  // no local holder left: EvictDirty with dirty data in the slot, else EvictClean
    logic link_forward;  // once the local part and the socket eviction are done, forward the request
    logic lsnp_answer;  // link snoop: answer once the local snoops are in
    line_state_e lsnp_kept;  // state the socket keeps after the link snoop (I, S or E)
  } pipe_result_t;

  // Snoop job for fb_snoop, one per slot at a time
  typedef struct packed {
    slot_t slot;
    line_t line;
    snp_op_e opcode;
    logic broadcast;  // every snoopable agent
    logic include_owner;
    logic include_sharers;
    agent_t owner;
    sharer_t sharers;
    logic exclude_valid;
    agent_t exclude;  // requester of an upgrade served as one, or the forward target
    agent_t fwd_agent;
    txn_t fwd_txn_id;
  } snoop_job_t;

  // Back-invalidation request from P4 or the sweep
  typedef enum logic [1:0] {
    BI_VICTIM   = 2'd0,
    BI_DRAIN    = 2'd1,
    BI_OFFLINE  = 2'd2,
    BI_UNCORR   = 2'd3
  } bi_reason_e;

  typedef struct packed {
    line_t line;
    bi_reason_e reason;
    dir_state_e state;
    logic broadcast;
    agent_t owner;
    sharer_t sharers;
    logic single_valid;  // offline sweep: only this agent
    agent_t single;
  } backinv_req_t;

  // Exclusive monitor port of each pipe (query at P3, update at P4)
  typedef enum logic [2:0] {
    MON_NONE        = 3'd0,
    MON_ARM         = 3'd1,  // arm the requester's monitor on the line
    MON_CLEAR_LINE  = 3'd2,  // clear every monitor on the line except the named agent's
    MON_CLEAR_AGENT = 3'd3,  // clear the requester's monitor
    MON_CLEAR_ALL   = 3'd4   // clear every monitor on the line, the named agent's too
  } mon_update_e;

  typedef struct packed {
    mon_update_e kind;
    agent_t agent;
    line_t line;
  } mon_update_t;

  // Memory read and write requests
  typedef struct packed {
    slot_t slot;
    line_t line;
    logic spec;
  } mem_read_t;

  typedef struct packed {
    slot_t slot;
    line_t line;
    logic strobed;  // use the slot's byte enables as strobes
  } mem_write_t;

  // Data egress command, tracker to data buffer
  typedef struct packed {
    slot_t slot;
    dat_op_e opcode;
    agent_t tgt;
    txn_t txn_id;
    line_state_e state;
    logic err;
    logic link;  // to LDAT out instead of DAT out
    slot_t link_slot;  // slot field of a link flit, the remote home's slot
    line_state_e fwd_state;
    logic no_be;  // every byte enable clear, for write-back data given to a link snoop
  } dat_send_t;

  // Arrival notice of data-in flits, data buffer to tracker, fb_snoop and fb_backinv
  typedef struct packed {
    slot_t slot;
    dat_op_e opcode;
    agent_t src;
    logic flit_idx;
    logic last;  // second flit of the line written
    line_state_e state;
    line_state_e fwd_state;
    logic be_any;  // any byte enable set in the line so far
    logic err;
    slot_t remote_slot;  // LDAT in: slot field of the flit, the remote home's slot
  } dat_arrival_t;

  // SECDED check bits for a data width: Hamming bits plus overall parity
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // Slot helpers
  function automatic logic slot_is_backinv(slot_t slot);
    return slot >= slot_t'(TrkEntries);
  endfunction

  // A line is remote when an enabled range of the map holds address bits [47:20]. A range of size 0
  // has its limit at its base and holds nothing.
  function automatic logic map_remote(line_t line, map_range_t [NumMapRanges-1:0] map);
    logic remote;
    map_addr_t address;
    address = line[LineW-1-:MapAddrW];
    remote = 1'b0;
    for (int n = 0; n < NumMapRanges; n++) begin
      if (map[n].enable && address >= map[n].base && map_limit_t'(address) < map[n].limit) begin
        remote = 1'b1;
      end
    end
    return remote;
  endfunction

  function automatic line_t paddr_line(paddr_t addr);
    return addr[PaW-1:LineOffW];
  endfunction

  function automatic set_t line_set(line_t line);
    return line[SetW-1:0];
  endfunction

  function automatic tag_t line_tag(line_t line);
    return line[LineW-1:SetW];
  endfunction

  function automatic logic line_pipe(line_t line);
    return line[0];
  endfunction

endpackage
