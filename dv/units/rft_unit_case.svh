// Case files of a unit testbench: stim.txt, expect.txt and config.txt in +casedir

// Every word of config.txt after the first, for a bench with settings
logic [31:0] config_words[$];

task automatic fail(input string reason);
  $display("TEST FAILED: %s", reason);
  $fatal(1, "%s", reason);
endtask

// The first word of config.txt is the case length in cycles. The file is read
// to its end, so that a word that is not hex fails here and not as a setting.
task automatic open_case();
  int config_fd;
  int code;
  logic [31:0] config_word;
  if (!$value$plusargs("casedir=%s", casedir)) fail("no +casedir= plusarg");
  stim_fd   = $fopen({casedir, "/stim.txt"}, "r");
  expect_fd = $fopen({casedir, "/expect.txt"}, "r");
  config_fd = $fopen({casedir, "/config.txt"}, "r");
  if (stim_fd == 0 || expect_fd == 0 || config_fd == 0) fail({"case files missing in ", casedir});
  if ($fscanf(config_fd, "%h", config_word) != 1) fail("config.txt is not parsed");
  total_cycles = int'(config_word);
  config_words.delete();
  code = $fscanf(config_fd, "%h", config_word);
  while (code == 1) begin
    config_words.push_back(config_word);
    code = $fscanf(config_fd, "%h", config_word);
  end
  if (!$feof(config_fd)) fail("config.txt holds a word that is not hex");
  $fclose(config_fd);
endtask

// Next setting of config.txt
task automatic config_next(output logic [31:0] word);
  if (config_words.size() == 0) fail("config.txt holds fewer settings than the bench reads");
  word = config_words.pop_front();
endtask
