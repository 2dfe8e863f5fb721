// ==========================================================================
// kx_uc_tests_err.svh : Kalix-UC protocol error and reset tests
// ==========================================================================

  // A well-formed run and its hit after an error, so a stuck block shows
  task automatic sane_after(bit thread, longint unsigned w);
    int mark;
    fill_wait(thread, w, 0, 9);
    mark = log_mark();
    request(thread, w, 0, 31);
    wait_responses();
    expect_that(log_hits(mark, thread) == 2, "block does not fill and hit after the error");
  endtask

  function automatic int drop_count(bit thread, int cause);
    return int'(model_reg(reg_drop(thread, cause)));
  endfunction

  // ------------------------------------------------------------------------
  // err_exit: request with an exit offset below its entry offset
  // ------------------------------------------------------------------------

  task automatic t_err_exit();
    longint unsigned w = window(64'h401, 3);
    int mark;
    announce_protocol("exit_before_entry");
    fill_wait(0, w, 8, 6);
    mark = log_mark();
    request(0, w, 8, 7);
    request(0, w, 8, 0);
    request(0, w, 8, 8);
    wait_responses();
    expect_that(log_hits(mark, 0) == 1 && log_count(mark, 0) == 3, "exit below entry did not miss");
    read_all();
    sane_after(1, window(64'h402, 3));
  endtask

  // ------------------------------------------------------------------------
  // err_count: beat counts of 0 and 7
  // ------------------------------------------------------------------------

  task automatic t_err_count();
    longint unsigned w = window(64'h411, 4);
    int malformed = drop_count(0, DROP_MALFORM);
    announce_protocol("fill_count");
    gen_run(0, w, 0, epoch_of(0), 9, 6);
    run_beats[0].count = 0;
    run_beats_now(0);
    gen_run(0, w, 0, epoch_of(0), 9, 6);
    run_beats[1].count = 7;
    run_beats_now(0);
    gen_run(0, w, 0, epoch_of(0), 4, 6);
    run_beats[0].count = 7;
    run_beats_now(0);
    wait_installed();
    expect_that(drop_count(0, DROP_MALFORM) == malformed + 3, "bad counts not dropped as MALFORM");
    sane_after(0, w);
  endtask

  // ------------------------------------------------------------------------
  // err_decrease: offsets that decrease within a run
  // ------------------------------------------------------------------------

  task automatic t_err_decrease();
    longint unsigned w = window(64'h421, 5);
    int malformed = drop_count(1, DROP_MALFORM);
    announce_protocol("offset_decrease");
    offsets_run(1, w, epoch_of(1), '{0, 4, 8, 6, 12}, 16);
    run_beats_now(1);
    offsets_run(1, w, epoch_of(1), '{0, 2, 4, 6, 8, 10, 8, 12}, 16);
    run_beats_now(1);
    wait_installed();
    expect_that(drop_count(1, DROP_MALFORM) == malformed + 2, "decreasing offsets not dropped as MALFORM");
    sane_after(1, w);
  endtask

  // ------------------------------------------------------------------------
  // err_first_offset: first micro-op offset other than the entry offset
  // ------------------------------------------------------------------------

  task automatic t_err_first_offset();
    longint unsigned w = window(64'h431, 6);
    int malformed = drop_count(0, DROP_MALFORM);
    announce_protocol("first_offset");
    offsets_run(0, w, epoch_of(0), '{4, 8, 12}, 16);
    run_beats[0].entry = 2;
    run_beats_now(0);
    offsets_run(0, w, epoch_of(0), '{4, 8, 12}, 16);
    run_beats[0].entry = 6;
    run_beats_now(0);
    wait_installed();
    expect_that(drop_count(0, DROP_MALFORM) == malformed + 2, "first offset not the entry, not dropped as MALFORM");
    sane_after(0, w);
  endtask

  // ------------------------------------------------------------------------
  // err_end_offset: end offset not above the last micro-op offset
  // ------------------------------------------------------------------------

  task automatic t_err_end_offset();
    longint unsigned w = window(64'h441, 7);
    int malformed = drop_count(1, DROP_MALFORM);
    announce_protocol("end_offset");
    offsets_run(1, w, epoch_of(1), '{0, 4, 8, 12, 16, 20, 24}, 24);
    run_beats_now(1);
    offsets_run(1, w, epoch_of(1), '{0, 4, 8}, 2);
    run_beats_now(1);
    wait_installed();
    expect_that(drop_count(1, DROP_MALFORM) == malformed + 2, "bad end offset not dropped as MALFORM");
    sane_after(1, w);
  endtask

  // ------------------------------------------------------------------------
  // err_orphan: beats that are not first with no open run
  // ------------------------------------------------------------------------

  task automatic t_err_orphan();
    longint unsigned w = window(64'h451, 8);
    int orphans0 = drop_count(0, DROP_ORPHAN);
    int orphans1 = drop_count(1, DROP_ORPHAN);
    announce_protocol("orphan_beat");
    gen_run(0, w, 0, epoch_of(0), 14, 6);
    run_beats[1].first = 1'b0;
    cy.fill_valid = 1'b1;
    cy.beat       = run_beats[1];
    beat_step();
    cy.fill_valid = 1'b1;
    cy.beat       = run_beats[2];
    beat_step();
    gen_run(1, w, 0, epoch_of(1), 3, 6);
    run_beats[0].first = 1'b0;
    run_beats_now(1);
    wait_installed();
    expect_that(drop_count(0, DROP_ORPHAN) == orphans0 + 2 && drop_count(1, DROP_ORPHAN) == orphans1 + 1,
                "orphan beats not counted");
    expect_that(kx_uc_model_open_state(0) == 0 && kx_uc_model_open_state(1) == 0, "orphan beat opened a run");
    sane_after(0, w);
    sane_after(1, w);
  endtask

  // ------------------------------------------------------------------------
  // reset_traffic: resets in the middle of random traffic
  // ------------------------------------------------------------------------

  task automatic t_reset_traffic();
    traffic_defaults();
    p_mode = 2;
    for (int k = 0; k < 6; k++) begin
      idle(rnd_range(50, 1500));
      reset(rnd_range(1, 6));
      read_all();
    end
    idle(1000);
  endtask
