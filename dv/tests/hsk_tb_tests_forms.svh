// Test programs for the burst forms of the fabric port

  task automatic test_bad_bursts();
    env.error("test_bad_bursts not written yet");
  endtask
