// ==========================================================================
// kx_uc_tests_mut.svh : Kalix-UC directed tests added for mutants
// ==========================================================================

  // ------------------------------------------------------------------------
  // mut_drop_first: a first beat that ends a drop
  // ------------------------------------------------------------------------

  // A run dropped before its last beat leaves its thread dropping. The next
  // first beat of that thread ends the drop silently and is handled as a
  // first beat, so its run of two lines installs and hits. The drop is made
  // by CTRL.EN clear, at the first beat and at a middle beat of a 3-line run,
  // and the abandoned run never sends its last beat.
  task automatic t_mut_drop_first();
    for (int t = 0; t < 2; t++)
      for (int beats = 1; beats <= 2; beats++) begin
        longint unsigned dropped = window(64'hC0 + 2 * t + beats, 17);
        longint unsigned next = window(64'hC8 + 2 * t + beats, 17);
        int mark;

        // Dropped run, left without its last beat
        ctrl(0, 3);
        gen_run(1'(t), dropped, 0, epoch_of(1'(t)), 18, 6);
        for (int i = 0; i < beats; i++) begin
          cy.fill_valid = 1'b1;
          cy.beat       = run_beats[i];
          beat_step();
        end
        ctrl(1, 3);

        // New run of the same thread
        fill_wait(1'(t), next, 0, 12);
        mark = log_mark();
        request(1'(t), next, 0, 31);
        request(1'(t), dropped, 0, 31);
        wait_responses();
        expect_that(log_hits(mark, 1'(t)) > 0 && log_count(mark, 1'(t)) - log_hits(mark, 1'(t)) == 1,
                    "run after an ended drop did not hit, or the dropped run did not miss");
      end
    read_all();
  endtask
