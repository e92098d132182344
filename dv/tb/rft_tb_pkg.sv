// Testbench models: random source, channel, sector formatter, scoreboard
package rft_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  // detector decisions per global track, {bit, rel, y, flags}
  int unsigned decision_log[32][$];

  // a register with its reset value and its implemented bits
  typedef struct packed {
    logic [11:0] offset;
    logic [31:0] reset;
    logic [31:0] mask;
  } register_row_t;

  `include "rft_tb_rng.svh"
  `include "rft_tb_track.svh"
  `include "rft_tb_sector.svh"
  `include "rft_tb_eqdesign.svh"
  `include "rft_tb_scoreboard.svh"
  `include "rft_tb_apb.svh"
  `include "rft_tb_servo.svh"
endpackage
