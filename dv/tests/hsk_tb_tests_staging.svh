// Test programs for the staging registers and their commits

  task automatic test_staging_reset();
  endtask

  task automatic test_staging_commit();
    env.error("test_staging_commit not written yet");
  endtask
