// ==========================================================================
// kx_uc_tests_toggle.svh : Kalix-UC directed tests for rarely driven nets
// ==========================================================================

  // ------------------------------------------------------------------------
  // toggle_fill_full: one thread holds the whole fill buffer
  // ------------------------------------------------------------------------

  // With one thread active, that thread may take every header and every line
  // of the fill buffer. Hits of one-line runs keep the RAM port busy while
  // FILL_WAIT is 15, so the installs fall behind as four runs of two lines
  // arrive back to back and hold four headers and eight lines. Two more
  // rounds queue three runs of one line and then one of three lines, so that
  // header 3 takes a third line, with its last offset above 15 in the first
  // round and below 16 in the second.
  task automatic t_toggle_fill_full();
    longint unsigned hot [2];
    for (int t = 0; t < 2; t++) begin
      ctrl(1, t ? 2 : 1);
      for (int k = 0; k < 2; k++) begin
        hot[k] = window(64'hD00 + 2 * t + k, k % SETS);
        fill_wait(1'(t), hot[k], 0, 6);
      end
      reg_write(REG_FILL_WAIT, 15);
      for (int n = 0; n < 160; n++) request(1'(t), hot[n % 2], 0, 31);
      idle(6);
      for (int r = 0; r < 4; r++) fill(1'(t), window(64'hD10 + 4 * t + r, r % SETS), 0, 12, 6, 2 * r);
      wait_installed();
      wait_responses();

      // Third line of header 3
      for (int e = 0; e < 2; e++) begin
        longint unsigned base = 64'hD20 + 8 * t + 4 * e;
        for (int n = 0; n < 160; n++) request(1'(t), hot[n % 2], 0, 31);
        idle(6);
        for (int r = 0; r < 3; r++) fill(1'(t), window(base + r, r % SETS), 0, 6, 6, r);
        fill(1'(t), window(base + 3, 1), e ? 0 : 16, 3, 1, 3);
        wait_installed();
        wait_responses();
      end
      reg_write(REG_FILL_WAIT, 4);
    end
    ctrl(1, 3);
    read_all();
  endtask
