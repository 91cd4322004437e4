    // Chirp-mode sample path tests
    task run_chirp_test(string name, output bit found);
      found = 0;
    endtask
