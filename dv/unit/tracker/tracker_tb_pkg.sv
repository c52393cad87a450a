package tracker_tb_pkg;
  import fb_pkg::*;

  // What the pipe model answers for a transaction
  typedef enum int {
    PLAN_MISS,  // allocating miss, data from memory, grant E
    PLAN_SC,  // clean sharers, data from memory, grant S
    PLAN_FWD,  // owner forwards, completion pass
    PLAN_FWD_EB,  // owner answers from its eviction buffer with dirty data
    PLAN_UNIQUE_SNOOP,  // ReadUnique on SC, memory data after the snoops
    PLAN_UNIQUE_FWD_EB,  // ReadUnique forwarded by an evicting owner, dirty data to the home
    PLAN_UPGRADE,  // served as an Upgrade, RSP_COMP after the snoops
    PLAN_EVICT_DIRTY,  // owner evicts, DBID and data
    PLAN_EVICT_CLEAN,
    PLAN_EVICT_STALE  // EvictDirty that no longer finds itself
  } plan_e;

  class read_c;
    int unsigned id;
    int slot;
    line_t line;
    bit spec;
    longint accepted;
    bit cancelled;
    bit done;
    longint done_edge;
    longint due;
    int txn_id;
  endclass

  class txn_c;
    int unsigned id;
    req_info_t req;
    admit_mark_t mark;  // driven on admit_mark_i with the request
    plan_e plan;
    replay_e replays[$];  // replays the pipe gives before a real answer
    dir_state_e replay_state = DIR_I;  // prior state the replays carry, DIR_I for a miss
    bit replay_tag_lost;  // the replays come from a tag-lost set
    bit wait_result;  // the first answer asks to wait for a back-invalidation
    bit replay_pending;
    longint admitted;
    int slot = -1;
    bit cleared;  // buf_clear seen for its slot
    bit pred_live;  // a transaction ahead on the line had not completed at admission
    bit line_busy;  // a transaction ahead on the line had not been seen freed at admission
    bit hazard;  // back-invalidation or P5 victim on the line at admission
    bit victim_at_admit;  // victim query on the line in the admission cycle

    // Lookup chosen by the pipe in the admission cycle
    int take_plan = -1;  // -1 at take_pct, 0 never, 1 whenever the pipe has nothing else
    bit on_release;  // admitted only in a cycle in which an entry frees
    bit admit_taken;
    bit admit_clear;  // admit_clear_o seen in the cycle after admission
    bit admit_dropped;  // taken but not clear, dropped by the pipe

    // Back-invalidation wait
    bit waiting;
    longint mark_edge;
    longint fresh_after;  // reads accepted before this edge hold stale data

    // Pipe passes
    int in_flight;
    int lookups;
    int lo_lookups;
    int hi_lookups;
    int stale_results;
    bit first_done;
    pipe_result_t first;
    longint first_edge = -1;
    bit holds;
    way_t way;
    bit stale_hold;  // a discarded pass allocated a way
    way_t stale_way;
    bit comp_issued;
    bit comp_done;
    longint issue_edge = -1;  // first lookup, from a port or at admission

    // Snoops and data
    bit snoop;
    bit snp_done;
    longint snp_done_edge = -1;
    snp_summary_t summary;
    bit data_home;  // snoop data comes to the home
    int arrivals;
    longint data_edge = -1;  // last data flit in the slot
    bit expect_dat;
    bit dat_sent_req;
    bit dat_sent;
    bit expect_rsp;
    rsp_op_e rsp_op;
    int rsp_seen;
    longint rsp_edge = -1;
    bit dbid;
    bit need_ack;
    bit ack_queued;
    bit ack_done;
    bit expect_wr;
    int writes;
    int writes_done;
    int reads_out;
    int reads_total;
    read_c spec_read;
    longint spec_edge = -1;
    bit cancel_check;
    longint cancel_due;
    bit cancelled;

    // Early answer behind a waiting miss
    bit miss_wait;  // last result missed and replays for a way or a back-invalidation entry
    longint miss_set[$];  // edges at which such waits began
    longint miss_end[$];  // and ended, one fewer while a wait is open
    bit early;
    longint early_edge = -1;

    // Life
    bit complete;
    longint complete_edge = -1;
    bit released;
    longint release_edge = -1;
  endclass

  class flight_c;
    txn_c txn;
    pipe_kind_e kind;
    longint accepted;
    bit stale;
    bit hi;
    bit admitted;  // taken at admission, dropped in PA unless the request is clear
  endclass

  // One entry of an input port queue
  class item_c;
    txn_c txn;
    longint due;
    dat_arrival_t arrival;
  endclass

  class bi_c;
    line_t line;
    longint created;
    longint shown;  // first edge with the line in bi_line_valid_i
    longint release_edge;
  endclass

endpackage
