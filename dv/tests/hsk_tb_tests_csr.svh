// Test programs for the register map

  task automatic test_csr_map();
    env.error("test_csr_map not written yet");
  endtask
