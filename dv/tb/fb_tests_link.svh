class fb_tests_link extends fb_tests_map;
  // LINK SETTINGS
  localparam longint unsigned RemoteBaseUnit = 64'h100;  // map range 0, tags 0x800 to 0x9ff
  localparam longint unsigned RemoteUnits = 64'h40;
  localparam int unsigned RemoteTagBase = 32'h800;
  localparam int unsigned ErrLinkErrResp = 14;

  int link_id = 5;
  int gateway_id = int'(NumAgents) - 1;
  int gw_reserve = 4;

  // What the watchers saw
  longint unsigned local_ack_cycle[line_t];  // last CompAck of a local requester on RSP in
  line_t req_line[int];  // line of each agent and txn, from the REQ flits

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run_link(string name);
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_small") name = name.substr(0, name.len() - 7);
    watch();
    watch_link();
    case (name)
      "top_link_socket_i": socket_i();
      "top_link_socket_s": socket_s();
      "top_link_socket_u": socket_u();
      "top_link_answers": answers();
      "top_link_compack": compack_order();
      "top_link_retry": retry();
      "top_link_errors": errors();
      "top_link_victim": victim_remote();
      "top_link_way_disable": way_disable_remote();
      "top_link_latency": link_latency();
      "top_link_forward": forward_requests();
      "top_link_random", "top_link_random_retry": link_random(fb_agent::MODE_MIXED);
      "top_link_random_cache", "top_link_random_cache_retry": link_random(fb_agent::MODE_RANDOM);
      default: tb_fail($sformatf("no test named %s", name));
    endcase
  endtask

  task automatic watch_link();
    fork
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.req_valid) req_line[int'(vif.req_flit.src) * 256 + int'(vif.req_flit.txn_id)] = paddr_line(vif.req_flit.addr);
        if (vif.rsp_in_valid && vif.rsp_in_flit.opcode == RSP_COMP_ACK) begin
          int key = int'(vif.rsp_in_flit.src) * 256 + int'(vif.rsp_in_flit.txn_id);
          if (req_line.exists(key)) local_ack_cycle[req_line[key]] = now;
        end
      end
    join_none
  endtask

  // SETUP
  static function line_t remote_line(int unsigned index, int unsigned set);
    return make_line(RemoteTagBase + index, set);
  endfunction

  function logic [ApbDataW-1:0] link_value(bit enable);
    return {3'b000, 5'(gw_reserve), 2'b00, 6'(gateway_id), 2'b00, 6'(link_id), 7'h00, enable};
  endfunction

  // Range 0 remote, the link ids and reserve written, and the link enabled by one commit, which locks them. The
  // remote home then opens the link, and every LSNP, LRSP in and LDAT in credit must come back. With a class
  // reservation set the commit is a raise (commit_map).
  task automatic link_setup(bit raise = 1'b0, bit raise_waits = 1'b0);
    longint unsigned limit;
    start();
    set_range(0, RemoteBaseUnit, RemoteUnits, 1'b1);
    reg_write(RegCfgLink, link_value(1'b1));
    env.remote.link_id = agent_t'(link_id);
    fbm_link_enable(1);
    fbm_link_gateway(gateway_id);
    commit_map("link enable", raise, raise_waits);
    expect_reg(RegActLink, 32'h1, 32'h1, "ACT_LINK.ENABLE after the commit that enables the link");
    env.remote.enabled = 1'b1;
    limit = now + 2000;
    while (env.remote.snp_credits < int'(NumSlots) || env.remote.rsp_credits < int'(RspInCredits) ||
           env.remote.dat_credits < int'(DatInCredits)) begin
      if (now > limit) begin
        tb_fail($sformatf("link credits not returned within 2,000 cycles of the commit: LSNP %0d, LRSP in %0d, LDAT in %0d",
                          env.remote.snp_credits, env.remote.rsp_credits, env.remote.dat_credits));
      end
      env.cycles(1);
    end
  endtask

  function void use_lines(ref line_t lines[$]);
    foreach (lines[idx]) begin
      if (fbm_link_remote(longint'(lines[idx])) != 0) env.remote.lines.push_back(lines[idx]);
    end
  endfunction

  // LINK REQUEST CHECKS
  function int unsigned link_mark();
    return env.remote.lreq_seen.size();
  endfunction

  function int unsigned link_count(line_t line, req_op_e op, int unsigned mark);
    int unsigned count = 0;
    for (int idx = int'(mark); idx < env.remote.lreq_seen.size(); idx++) begin
      if (paddr_line(env.remote.lreq_seen[idx].addr) == line && env.remote.lreq_seen[idx].opcode == op &&
          env.remote.lreq_seen[idx].allow_retry) count++;
    end
    return count;
  endfunction

  function int unsigned link_total(line_t line, int unsigned mark);
    int unsigned count = 0;
    for (int idx = int'(mark); idx < env.remote.lreq_seen.size(); idx++) begin
      if (paddr_line(env.remote.lreq_seen[idx].addr) == line && env.remote.lreq_seen[idx].allow_retry) count++;
    end
    return count;
  endfunction

  function void expect_link(line_t line, req_op_e op, int unsigned mark, string what);
    if (link_count(line, op, mark) != 1 || link_total(line, mark) != 1) begin
      tb_fail($sformatf("%s: line 0x%0h sent %0d link requests, %0d of them %s, expected exactly one %s", what, line,
                        link_total(line, mark), link_count(line, op, mark), op.name(), op.name()));
    end
  endfunction

  function void expect_no_link(line_t line, int unsigned mark, string what);
    if (link_total(line, mark) != 0) begin
      tb_fail($sformatf("%s: line 0x%0h sent %0d link requests, expected none", what, line, link_total(line, mark)));
    end
  endfunction

  function void expect_sock(line_t line, int want, string what);
    int held = env.remote.sock_of(line);
    if (held != want) begin
      tb_fail($sformatf("%s: line 0x%0h socket state %s at the remote home, expected %s", what, line,
                        fb_remote_home::sock_name(held), fb_remote_home::sock_name(want)));
    end
  endfunction

  // Any request an agent can send for the line, with the agent model's own data and rules
  task automatic link_req(int agent, req_op_e op, line_t line);
    bit sent;
    case (op)
      REQ_READ_SHARED: sent = env.agents[agent].read_shared(line);
      REQ_READ_UNIQUE: sent = env.agents[agent].read_unique(line);
      REQ_UPGRADE: sent = env.agents[agent].upgrade(line);
      REQ_READ_ONCE: sent = env.agents[agent].read_once(line);
      REQ_READ_EXCL: sent = env.agents[agent].read_excl(line);
      REQ_STORE_EXCL: sent = env.agents[agent].store_excl(line);
      REQ_CLEAN_SHARED: sent = env.agents[agent].clean_shared(line);
      REQ_CLEAN_INVALID: sent = env.agents[agent].clean_invalid(line);
      REQ_WRITE_CLEAN: sent = env.agents[agent].write_clean(line);
      REQ_EVICT_CLEAN, REQ_EVICT_DIRTY: sent = env.agents[agent].evict(line);
      default: sent = 1'b0;
    endcase
    if (!sent) tb_fail($sformatf("agent %0d could not issue %s to line 0x%0h", agent, op.name(), line));
    env.wait_agent(agent);
  endtask

  task automatic expect_link_code(int unsigned code, string what);
    logic [ApbDataW-1:0] value;
    reg_read(RegErrStatus, value);
    if (!value[0] || value[7:4] != 4'(code)) begin
      tb_fail($sformatf("%s: ERR_STATUS 0x%08h, expected code %0d logged", what, value, code));
    end
  endtask

  // One request with its check: the link request it must send (or none) and the grant the requester must get
  task automatic link_case(int agent, req_op_e op, line_t line, int want_link, line_state_e want_state, string what);
    int unsigned mark = link_mark();
    link_req(agent, op, line);
    env.wait_quiet(30);
    if (want_link < 0) expect_no_link(line, mark, what);
    else expect_link(line, req_op_e'(want_link), mark, what);
    expect_state(agent, line, want_state);
  endtask

  // SOCKET I
  task automatic socket_i();
    line_t line;
    link_setup();

    env.knobs.link_grant_e_pct = 100;
    line = remote_line(1, 10);
    link_case(0, REQ_READ_SHARED, line, REQ_READ_SHARED, ST_E, "ReadShared from socket I, link grant E");
    expect_sock(line, fb_remote_home::SockU, "ReadShared granted E");

    env.knobs.link_grant_e_pct = 0;
    line = remote_line(2, 10);
    link_case(0, REQ_READ_SHARED, line, REQ_READ_SHARED, ST_S, "ReadShared from socket I, link grant S");
    expect_sock(line, fb_remote_home::SockS, "ReadShared granted S");

    env.knobs.link_grant_e_pct = 100;
    line = remote_line(3, 10);
    link_case(1, REQ_READ_EXCL, line, REQ_READ_SHARED, ST_S, "ReadExcl from socket I");
    expect_sock(line, fb_remote_home::SockU, "ReadExcl granted E at the link");

    line = remote_line(4, 10);
    link_case(2, REQ_READ_UNIQUE, line, REQ_READ_UNIQUE, ST_M, "ReadUnique from socket I");
    expect_sock(line, fb_remote_home::SockU, "ReadUnique");

    line = remote_line(5, 10);
    link_case(3, REQ_READ_ONCE, line, REQ_READ_ONCE, ST_I, "ReadOnce from socket I");
    expect_sock(line, fb_remote_home::SockI, "ReadOnce");

    // StoreExcl after a ReadExcl that the link granted S, so the Upgrade goes on the link
    env.knobs.link_grant_e_pct = 0;
    line = remote_line(6, 10);
    link_case(4, REQ_READ_EXCL, line, REQ_READ_SHARED, ST_S, "ReadExcl from socket I, link grant S");
    link_case(4, REQ_STORE_EXCL, line, REQ_UPGRADE, ST_M, "StoreExcl from socket S");
    expect_sock(line, fb_remote_home::SockU, "StoreExcl");

    // Evictions of the last holder are the socket's evictions
    link_case(4, REQ_EVICT_DIRTY, line, REQ_EVICT_DIRTY, ST_I, "EvictDirty of the last holder");
    expect_sock(line, fb_remote_home::SockI, "EvictDirty");
    line = remote_line(2, 10);
    link_case(0, REQ_EVICT_CLEAN, line, REQ_EVICT_CLEAN, ST_I, "EvictClean of the last holder");
    expect_sock(line, fb_remote_home::SockI, "EvictClean");

    // WriteClean keeps the socket unique
    line = remote_line(4, 10);
    link_case(2, REQ_WRITE_CLEAN, line, REQ_WRITE_CLEAN, ST_E, "WriteClean of a unique socket");
    expect_sock(line, fb_remote_home::SockU, "WriteClean");
    env.flush_and_check();
  endtask

  // SOCKET S
  task automatic socket_s();
    line_t line = remote_line(10, 20);
    line_t line_b = remote_line(11, 20);
    link_setup();
    env.knobs.link_grant_e_pct = 0;

    link_case(0, REQ_READ_SHARED, line, REQ_READ_SHARED, ST_S, "first ReadShared");
    link_case(1, REQ_READ_SHARED, line, REQ_READ_ONCE, ST_S, "ReadShared from socket S (SC row takes memory data)");
    link_case(2, REQ_READ_EXCL, line, REQ_READ_ONCE, ST_S, "ReadExcl from socket S");
    link_case(3, REQ_READ_ONCE, line, REQ_READ_ONCE, ST_I, "ReadOnce from socket S");
    link_case(0, REQ_UPGRADE, line, REQ_UPGRADE, ST_M, "Upgrade from socket S");
    expect_state(1, line, ST_I);
    expect_state(2, line, ST_I);
    expect_sock(line, fb_remote_home::SockU, "Upgrade");

    link_case(0, REQ_READ_SHARED, line_b, REQ_READ_SHARED, ST_S, "ReadShared of a second line");
    link_case(1, REQ_READ_UNIQUE, line_b, REQ_READ_UNIQUE, ST_M, "ReadUnique from socket S");
    expect_state(0, line_b, ST_I);
    expect_sock(line_b, fb_remote_home::SockU, "ReadUnique from socket S");
    link_case(1, REQ_EVICT_DIRTY, line_b, REQ_EVICT_DIRTY, ST_I, "EvictDirty of the last holder");

    // EvictClean of one of two sharers keeps the socket, the last one evicts it
    line_b = remote_line(12, 20);
    link_case(0, REQ_READ_SHARED, line_b, REQ_READ_SHARED, ST_S, "ReadShared");
    link_case(1, REQ_READ_SHARED, line_b, REQ_READ_ONCE, ST_S, "second sharer");
    link_case(0, REQ_EVICT_CLEAN, line_b, -1, ST_I, "EvictClean of one of two sharers");
    expect_sock(line_b, fb_remote_home::SockS, "one sharer left");
    link_case(1, REQ_EVICT_CLEAN, line_b, REQ_EVICT_CLEAN, ST_I, "EvictClean of the last sharer");
    expect_sock(line_b, fb_remote_home::SockI, "no sharer left");
    env.flush_and_check();
  endtask

  // SOCKET UNIQUE
  task automatic socket_u();
    line_t line = remote_line(20, 30);
    line_t line_b = remote_line(21, 30);
    line_t line_c = remote_line(22, 30);
    link_setup();
    env.knobs.link_grant_e_pct = 100;

    // UX with a dirty owner: reads are served by the socket
    link_case(0, REQ_READ_UNIQUE, line, REQ_READ_UNIQUE, ST_M, "ReadUnique");
    link_case(1, REQ_READ_SHARED, line, -1, ST_S, "ReadShared of a line owned in the socket");
    expect_state(0, line, ST_O);
    link_case(2, REQ_READ_ONCE, line, REQ_READ_ONCE, ST_I, "ReadOnce of an SD line (row takes snoop data, else memory)");
    link_case(1, REQ_UPGRADE, line, -1, ST_M, "Upgrade in a unique socket");
    expect_state(0, line, ST_I);
    link_case(3, REQ_READ_UNIQUE, line, -1, ST_M, "ReadUnique of a line owned in the socket");
    link_case(3, REQ_WRITE_CLEAN, line, REQ_WRITE_CLEAN, ST_E, "WriteClean of the owner");
    expect_sock(line, fb_remote_home::SockU, "WriteClean");
    link_case(3, REQ_EVICT_CLEAN, line, REQ_EVICT_CLEAN, ST_I, "EvictClean of the last holder");
    expect_sock(line, fb_remote_home::SockI, "EvictClean");

    // SCU: a ReadExcl granted E at the link leaves clean sharers in a unique socket
    link_case(0, REQ_READ_EXCL, line_b, REQ_READ_SHARED, ST_S, "ReadExcl, link grant E");
    link_case(1, REQ_READ_SHARED, line_b, REQ_READ_ONCE, ST_S, "ReadShared on SCU");
    link_case(2, REQ_READ_UNIQUE, line_b, REQ_READ_ONCE, ST_M, "ReadUnique on SCU (memory after responses)");
    expect_state(0, line_b, ST_I);
    expect_state(1, line_b, ST_I);
    link_case(0, REQ_READ_EXCL, line_c, REQ_READ_SHARED, ST_S, "ReadExcl of a third line");
    link_case(0, REQ_STORE_EXCL, line_c, -1, ST_M, "StoreExcl on SCU needs no link request");
    link_case(0, REQ_EVICT_DIRTY, line_c, REQ_EVICT_DIRTY, ST_I, "EvictDirty of the last holder");
    env.flush_and_check();
  endtask

  // LINK ANSWERS AGAINST LOCAL REQUESTS
  task automatic answers();
    line_t line;
    int unsigned mark;
    link_setup();

    // ReadShared granted S: ReadShared and ReadExcl get S
    env.knobs.link_grant_e_pct = 0;
    link_case(0, REQ_READ_SHARED, remote_line(30, 40), REQ_READ_SHARED, ST_S, "ReadShared, link S");
    link_case(0, REQ_READ_EXCL, remote_line(31, 40), REQ_READ_SHARED, ST_S, "ReadExcl, link S");

    // ReadShared granted E: ReadShared takes E, ReadExcl S in SCU
    env.knobs.link_grant_e_pct = 100;
    link_case(0, REQ_READ_SHARED, remote_line(32, 40), REQ_READ_SHARED, ST_E, "ReadShared, link E");
    link_case(0, REQ_READ_EXCL, remote_line(33, 40), REQ_READ_SHARED, ST_S, "ReadExcl, link E");
    expect_sock(remote_line(33, 40), fb_remote_home::SockU, "ReadExcl, link E");

    // ReadUnique granted E, and M with a remote agent's dirty line
    link_case(1, REQ_READ_UNIQUE, remote_line(34, 40), REQ_READ_UNIQUE, ST_M, "ReadUnique, link E");
    line = remote_line(35, 40);
    env.remote.ra_request(line, fb_remote_home::RaReadUnique);
    env.cycles(5);
    env.remote.ra_request(line, fb_remote_home::RaStore);
    env.cycles(5);
    env.knobs.link_dirty_pct = 100;
    mark = link_mark();
    void'(env.agents[1].read_unique(line));
    env.wait_agent(1);
    env.wait_quiet(30);
    expect_link(line, REQ_READ_UNIQUE, mark, "ReadUnique, link M");
    expect_grant(1, line, ST_M, 1'b0);
    env.knobs.link_dirty_pct = 50;

    // Upgrade answered RSP_COMP E
    env.knobs.link_grant_e_pct = 0;
    line = remote_line(36, 40);
    link_case(2, REQ_READ_SHARED, line, REQ_READ_SHARED, ST_S, "ReadShared before Upgrade");
    link_case(2, REQ_UPGRADE, line, REQ_UPGRADE, ST_M, "Upgrade, link RSP_COMP");
    expect_true(env.agents[2].last_grant_data[line] == 1'b0, "Upgrade answered RSP_COMP at the link got data locally");

    // Upgrade answered with data: a remote agent's snoop passes the waiting Upgrade and takes the socket's copy
    line = remote_line(37, 40);
    link_case(3, REQ_READ_SHARED, line, REQ_READ_SHARED, ST_S, "ReadShared before a passed Upgrade");
    env.remote.hold_answers = 1'b1;
    mark = link_mark();
    void'(env.agents[3].upgrade(line));
    while (link_total(line, mark) == 0) env.cycles(1);
    env.remote.ra_request(line, fb_remote_home::RaReadUnique, int'(SNP_UNIQUE), 1'b1);
    env.remote.hold_answers = 1'b0;
    env.wait_agent(3);
    env.wait_quiet(30);
    expect_link(line, REQ_UPGRADE, mark, "Upgrade passed by a link snoop");
    expect_grant(3, line, ST_E, 1'b0);
    expect_true(env.agents[3].last_grant_data[line] == 1'b1, "Upgrade answered with link data got no data locally");

    // ReadOnce answered DAT_COMP_DATA I leaves the socket state as it is
    line = remote_line(38, 40);
    link_case(0, REQ_READ_SHARED, line, REQ_READ_SHARED, ST_S, "ReadShared before ReadOnce");
    link_case(1, REQ_READ_ONCE, line, REQ_READ_ONCE, ST_I, "ReadOnce in socket S");
    expect_sock(line, fb_remote_home::SockS, "ReadOnce leaves the socket state");
    env.flush_and_check();
  endtask

  // The link CompAck leaves only after the local requester's CompAck
  task automatic compack_order();
    req_op_e ops[$] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_EXCL};
    line_t line;
    link_setup();
    env.agents[0].comp_ack_delay = 60;
    foreach (ops[idx]) begin
      line = remote_line(40 + idx, 50);
      link_req(0, ops[idx], line);
      env.wait_quiet(100);
      expect_true(local_ack_cycle.exists(line) && env.remote.ack_cycle.exists(line),
                  $sformatf("%s line 0x%0h: CompAck missing on RSP in or LRSP out", ops[idx].name(), line));
      $display("INFO: %s local CompAck cycle %0d, link CompAck cycle %0d", ops[idx].name(), local_ack_cycle[line],
               env.remote.ack_cycle[line]);
      expect_true(env.remote.ack_cycle[line] > local_ack_cycle[line],
                  $sformatf("%s line 0x%0h: link CompAck in cycle %0d, local CompAck in cycle %0d", ops[idx].name(), line,
                            env.remote.ack_cycle[line], local_ack_cycle[line]));
    end
    env.agents[0].comp_ack_delay = 0;
    env.flush_and_check();
  endtask

  // Every first send is retried, and the resend after the credit grant is served
  task automatic retry();
    req_op_e ops[$] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE};
    line_t line;
    link_setup();
    env.knobs.link_retry_pct = 100;
    foreach (ops[idx]) begin
      line = remote_line(50 + idx, 60);
      link_req(idx, ops[idx], line);
    end
    line = remote_line(50, 60);
    link_req(0, REQ_EVICT_CLEAN, line);
    env.wait_quiet(100);
    expect_true(env.remote.retries >= 4, $sformatf("%0d link retries, expected 4", env.remote.retries));
    expect_true(env.remote.credit_grants == env.remote.retries, "a retried link request was not resent");
    env.knobs.link_retry_pct = 0;
    env.flush_and_check();
  endtask

  // An error response gives the requester an error and leaves the socket, flagged data is passed on flagged
  task automatic errors();
    line_t line = remote_line(60, 70);
    line_t line_b = remote_line(61, 70);
    link_setup();
    clear_errors();
    env.knobs.link_err_pct = 100;
    void'(env.agents[0].read_shared(line));
    env.wait_agent(0);
    env.knobs.link_err_pct = 0;
    expect_true(env.agents[0].errors == 1, "ReadShared answered with a link error got no error response");
    expect_state(0, line, ST_I);
    expect_sock(line, fb_remote_home::SockI, "error response");
    expect_link_code(ErrLinkErrResp, "link error response");

    clear_errors();
    env.knobs.link_data_err_pct = 100;
    void'(env.agents[1].read_unique(line_b));
    env.wait_agent(1);
    env.knobs.link_data_err_pct = 0;
    expect_true(env.agents[1].last_grant_err.exists(line_b) && env.agents[1].last_grant_err[line_b],
                "flagged link data was not passed on flagged");
    expect_state(1, line_b, ST_M);
    expect_sock(line_b, fb_remote_home::SockU, "flagged data keeps the grant");
    expect_link_code(ErrLinkErrResp, "flagged link data");
    env.flush_and_check();
  endtask

  // SOCKET EVICTION BY A VICTIM
  task automatic victim_remote();
    line_t lines[$];
    int unsigned mark;
    int unsigned evictions;
    link_setup();
    mark = link_mark();
    for (int idx = 0; idx <= int'(SfWays); idx++) begin
      lines.push_back(remote_line(80 + idx, 77));
      void'(env.agents[idx % 4].read_unique(lines[idx]));
      env.wait_agent(idx % 4);
    end
    env.wait_quiet(100);
    evictions = 0;
    foreach (lines[idx]) evictions += link_count(lines[idx], REQ_EVICT_DIRTY, mark) + link_count(lines[idx], REQ_EVICT_CLEAN, mark);
    expect_true(evictions == 1, $sformatf("%0d socket evictions after a remote victim, expected 1", evictions));
    env.flush_and_check();
  endtask

  // SOCKET EVICTION BY A WAY DRAIN
  task automatic way_disable_remote();
    line_t lines[$];
    int unsigned mark;
    int way;
    int unsigned evictions = 0;
    link_setup();
    calibrate();
    for (int idx = 0; idx < int'(SfWays); idx++) begin
      lines.push_back(remote_line(100 + idx, 88));
      void'(env.agents[idx % 4].read_unique(lines[idx]));
      env.wait_agent(idx % 4);
    end
    find_way(lines[0], way);
    mark = link_mark();
    reg_write(RegCfgWayEnable, ~(32'h1 << way) & ((32'h1 << SfWays) - 1));
    commit_and_wait(20000, "way disable with a remote line");
    env.wait_quiet(100);
    foreach (lines[idx]) evictions += link_count(lines[idx], REQ_EVICT_DIRTY, mark) + link_count(lines[idx], REQ_EVICT_CLEAN, mark);
    expect_true(evictions == 1, $sformatf("%0d socket evictions after a way drain of a full set, expected 1", evictions));
    expect_state(0, lines[0], ST_I);
    expect_sock(lines[0], fb_remote_home::SockI, "way drain");
    env.flush_and_check();
  endtask

  // FORWARDED REQUESTS
  // From socket I the request goes to the remote home at once, from a unique socket after the socket's eviction
  task automatic forward_requests();
    line_t line;
    int unsigned mark;
    link_setup();

    line = remote_line(130, 110);
    mark = link_mark();
    do_write(0, line, 1'b1, pattern(1), '1);
    env.wait_quiet(30);
    expect_link(line, REQ_WRITE_UNIQUE_FULL, mark, "WriteUniqueFull from socket I");
    mark = link_mark();
    do_write(1, line, 1'b0, pattern(2), {32'h0, 32'hffff_0000});
    env.wait_quiet(30);
    expect_link(line, REQ_WRITE_UNIQUE_PTL, mark, "WriteUniquePtl from socket I");
    mark = link_mark();
    do_atomic(2, line, ATOMIC_ADD, 1'b1, 8, 64'h10);
    env.wait_quiet(30);
    expect_link(line, REQ_ATOMIC, mark, "Atomic from socket I");
    mark = link_mark();
    link_req(3, REQ_CLEAN_INVALID, line);
    env.wait_quiet(30);
    expect_link(line, REQ_CLEAN_INVALID, mark, "CleanInvalid from socket I");
    mark = link_mark();
    link_req(3, REQ_CLEAN_SHARED, line);
    env.wait_quiet(30);
    expect_link(line, REQ_CLEAN_SHARED, mark, "CleanShared from socket I");

    // From a unique socket with a dirty owner: the socket eviction first, then the forwarded request
    line = remote_line(131, 110);
    make_dirty(0, line);
    mark = link_mark();
    do_write(1, line, 1'b0, pattern(3), {32'h0000_ffff, 32'h0});
    env.wait_quiet(30);
    expect_true(link_count(line, REQ_EVICT_DIRTY, mark) == 1 && link_count(line, REQ_WRITE_UNIQUE_PTL, mark) == 1,
                "WriteUniquePtl in a unique socket did not send EvictDirty and then the write");
    expect_state(0, line, ST_I);
    expect_sock(line, fb_remote_home::SockI, "forwarded write");

    line = remote_line(132, 110);
    make_dirty(0, line);
    mark = link_mark();
    do_atomic(1, line, ATOMIC_SWAP, 1'b0, 4, 64'h1234);
    env.wait_quiet(30);
    expect_true(link_count(line, REQ_EVICT_DIRTY, mark) == 1 && link_count(line, REQ_ATOMIC, mark) == 1,
                "Atomic in a unique socket did not send EvictDirty and then the atomic");

    line = remote_line(133, 110);
    make_dirty(0, line);
    mark = link_mark();
    link_req(1, REQ_CLEAN_INVALID, line);
    env.wait_quiet(30);
    expect_true(link_count(line, REQ_EVICT_DIRTY, mark) == 1 && link_count(line, REQ_CLEAN_INVALID, mark) == 1,
                "CleanInvalid in a unique socket did not send EvictDirty and then the CleanInvalid");

    // CleanShared keeps the socket: its dirty data goes by WriteClean first
    line = remote_line(134, 110);
    make_dirty(0, line);
    mark = link_mark();
    link_req(1, REQ_CLEAN_SHARED, line);
    env.wait_quiet(30);
    expect_true(link_count(line, REQ_WRITE_CLEAN, mark) == 1 && link_count(line, REQ_CLEAN_SHARED, mark) == 1,
                "CleanShared in a unique socket did not send WriteClean and then the CleanShared");
    expect_state(0, line, ST_E);
    expect_sock(line, fb_remote_home::SockU, "CleanShared");

    // A stash of a remote line is dropped and sends nothing on the link
    line = remote_line(135, 110);
    mark = link_mark();
    if (!env.agents[2].stash_once(line, 1'b0, 3)) tb_fail("agent 2 could not send StashOnceShared");
    env.wait_agent(2);
    env.wait_quiet(30);
    expect_no_link(line, mark, "StashOnceShared of a remote line");
    env.flush_and_check();
  endtask

  // UNLOADED LATENCY OF A REMOTE MISS
  task automatic link_latency();
    line_t line = remote_line(120, 99);
    longint unsigned cycles;
    link_setup();
    env.wait_quiet(50);
    env.remote.first_lreq_cycle = 0;
    void'(env.agents[0].read_shared(line));
    while (env.remote.first_lreq_cycle == 0) env.cycles(1);
    cycles = env.remote.first_lreq_cycle - env.fabric.last_req_cycle;
    env.wait_agent(0);
    $display("FIGURE link_latency_lreq_cycles %0d", cycles);
    expect_true(cycles <= 8, $sformatf("unloaded latency of a remote miss %0d cycles (REQ flit to LREQ flit) is above the 8-cycle target",
                                       cycles));
    env.flush_and_check();
  endtask

  // RANDOM TRAFFIC
  // Every agent runs mixed traffic over lines of which a share is remote, while the remote agents snoop the socket
  task automatic link_random(fb_agent::mode_e mode);
    line_t lines[$];
    int unsigned count = knobs.lines;
    int unsigned remote_count = (count * knobs.remote_pct + 99) / 100;
    link_setup();
    for (int idx = 0; idx < int'(count); idx++) begin
      if (idx < int'(remote_count)) lines.push_back(remote_line(300 + idx, 500 + idx % 7));
      else lines.push_back(make_line(200 + idx, 500 + idx % 7));
    end
    use_lines(lines);
    foreach (env.agents[idx]) begin
      if (idx >= int'(knobs.agents)) continue;
      env.agents[idx].lines = lines;
      env.agents[idx].mode = mode;
      env.agents[idx].ops_left = knobs.ops / knobs.agents + 1;
    end
    while (env.agents_busy() || grants_left()) env.cycles(100);
    env.flush_and_check();
    env.report();
  endtask

  function bit grants_left();
    foreach (env.agents[idx]) begin
      if (env.agents[idx].ops_left != 0) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
