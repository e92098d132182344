// Case files of a unit testbench: stim.txt, expect.txt and config.txt in +casedir

task automatic fail(input string reason);
  $display("TEST FAILED: %s", reason);
  $fatal(1, "%s", reason);
endtask

task automatic open_case();
  int config_fd;
  logic [31:0] config_word;
  if (!$value$plusargs("casedir=%s", casedir)) fail("no +casedir= plusarg");
  stim_fd   = $fopen({casedir, "/stim.txt"}, "r");
  expect_fd = $fopen({casedir, "/expect.txt"}, "r");
  config_fd = $fopen({casedir, "/config.txt"}, "r");
  if (stim_fd == 0 || expect_fd == 0 || config_fd == 0) fail({"case files missing in ", casedir});
  if ($fscanf(config_fd, "%h", config_word) != 1) fail("config.txt is not parsed");
  $fclose(config_fd);
  total_cycles = int'(config_word);
endtask
