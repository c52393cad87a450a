class fb_tests_mutants2 extends fb_tests_mutants;

  function new(fb_env env);
    super.new(env);
  endfunction

  task automatic run(string name);
    case (name)
      "top_mig_unique_decay": mig_unique_decay();
      default: super.run(name);
    endcase
  endtask

  // MIGRATORY GRANT ENDED BY A READUNIQUE
  task automatic mig_unique_decay();
    line_t line = make_line(530, 236);
    logic [ApbDataW-1:0] grants_before;
    logic [ApbDataW-1:0] decays_before;
    logic [ApbDataW-1:0] grants_after;
    logic [ApbDataW-1:0] decays_after;
    start();

    set_control(1'b1, 1);
    commit_and_wait(100, "migratory mode on");
    reg_read(RegPerf0 + 4 * PerfMigGrant, grants_before);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays_before);

    build_counter(0, 1, line);
    request(2, REQ_READ_SHARED, line);
    expect_grant(2, line, ST_E, 1'b1);

    // The grantee is still clean when another agent takes the line unique, so the counter decays
    // at the completion pass and the next reader is not granted the line. The agent writes the line
    // after its ReadUnique.
    request(3, REQ_READ_UNIQUE, line);
    expect_state(2, line, ST_I);
    expect_state(3, line, ST_M);
    request(4, REQ_READ_SHARED, line);
    expect_grant(4, line, ST_S, 1'b1);

    reg_read(RegPerf0 + 4 * PerfMigGrant, grants_after);
    reg_read(RegPerf0 + 4 * PerfMigDecay, decays_after);
    expect_true(grants_after - grants_before == 1, $sformatf("MIG_GRANT counted %0d grants, expected 1",
                                                             grants_after - grants_before));
    expect_true(decays_after - decays_before == 1, $sformatf("MIG_DECAY counted %0d decays, expected 1",
                                                             decays_after - decays_before));
    env.flush_and_check();
  endtask

endclass
