  // ==========================================================================
  // kx_uc_tests_review.svh : Kalix-UC directed tests of review findings
  // ==========================================================================

  // Run A of 18 micro-ops in ways 0 to 2 and run B of one line in way 3 of
  // set 5, both thread 0
  task automatic review_setup(output longint unsigned a, output longint unsigned b);
    a = window(64'h100, 5);
    b = window(64'h101, 5);
    fill_wait(0, a, 0, 18);
    fill_wait(0, b, 0, 6);
  endtask

  // A hit of the three-line run A leaves B as the victim of the next evict
  task automatic t_plru_three_line();
    longint unsigned a, b;
    int mark, hits_a, hits_b;

    review_setup(a, b);
    request(0, a, 0, 31);
    wait_responses();

    fill_wait(0, window(64'h102, 5), 0, 6);

    mark = log_mark();
    request(0, a, 0, 31);
    wait_responses();
    hits_a = log_hits(mark, 0);
    mark = log_mark();
    request(0, b, 0, 31);
    wait_responses();
    hits_b = log_hits(mark, 0);

    expect_that(hits_a == 3, $sformatf("run A just hit was evicted (%0d hit responses)", hits_a));
    expect_that(hits_b == 0, $sformatf("cold run B stayed (%0d hit responses)", hits_b));
  endtask

  // A stream of hits on A holds its lines while a run of the same half
  // waits to install. The evict step takes the cold run B instead, so
  // neither thread's installs stall.
  task automatic t_evict_hot_run();
    longint unsigned a, b;
    int unsigned installs, space;
    longint start;
    int mark;

    review_setup(a, b);
    mark = log_mark();
    for (int i = 0; i < 600; i++) request(0, a, 0, 31);
    // The run's first step comes in the cycle after its last beat, so the
    // beat waits 8 cycles for the first hits of A to hold and touch its lines.
    fill(0, window(64'h102, 5), 0, 6, 6, 8);
    start = now;
    while (kx_uc_model_installs_queued() > 0 || beats_pending()) begin
      step();
      if (now - start > 200) break;
    end
    expect_that(now - start <= 200, "install behind a stream of hits on a held run did not finish in 200 cycles");

    for (int i = 0; i < 8; i++) fill_wait(1, window(64'h200 + i, 9), 0, 6);
    wait_responses(8000);
    wait_installed(4000);
    expect_that(log_hits(mark, 0) == 3 * 600,
                $sformatf("hot run A not kept: %0d hit responses of 1800", log_hits(mark, 0)));
    reg_read(REG_INSTALL, installs);
    expect_that(installs == 3, $sformatf("INSTALL[0] %0d, 3 expected", installs));
    reg_read(REG_DROP + 'h40 + 4 * 4, space);
    expect_that(space == 0, $sformatf("DROP[1][SPACE] %0d", space));
  endtask

  // A run of thread 1 waits in the install queue behind an install of
  // thread 0 whose half is held by stalled responses, while thread 1 is
  // flushed 256 times and its epoch wraps to the run's ticket
  task automatic t_epoch_wrap_queued();
    longint unsigned a, b, r;
    int mark, hits_r;
    int unsigned installs;

    review_setup(a, b);
    r = window(64'h300, 9);
    hold_ready_low = 1'b1;
    request(0, a, 0, 31);
    request(0, b, 0, 31);
    idle(12);
    fill(0, window(64'h102, 5), 0, 6);
    idle(20);
    fill(1, r, 0, 6);
    idle(10);
    for (int i = 0; i < 256; i++) flush(1'b0, 1'b1);
    idle(10);
    hold_ready_low = 1'b0;
    wait_responses(8000);
    wait_installed(4000);

    reg_read(REG_INSTALL + 'h40, installs);
    expect_that(installs == 0, $sformatf("INSTALL[1] %0d after its epoch wrapped to the ticket", installs));
    mark = log_mark();
    request(1, r, 0, 31);
    wait_responses();
    hits_r = log_hits(mark, 1);
    expect_that(hits_r == 0, "run queued across an epoch wrap hits");
  endtask
