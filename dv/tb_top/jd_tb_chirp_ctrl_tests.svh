    // Chirp-mode launch, DAC and register tests
    task run_chirp_ctrl_test(string name, output bit found);
      found = 0;
    endtask
