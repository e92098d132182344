// Write data sources per track and writer-bus capture, included in rft_tb_top

// The interface of this release holds the writer bus and TREADY low. Set
// once the write formatter is built, the bus carries its slot in every cycle.
localparam bit WriteFormatterBuilt = 1'b1;

// source state: the bytes still to send, the cycles without an offer, and
// how often the source pauses on its own
byte unsigned       write_queue          [       NT] [$];
int                 write_sent           [       NT];
longint             write_gap_from       [       NT];
longint             write_gap_to         [       NT];
int                 write_pause_permille;
bit                 write_no_tlast       [       NT];
rft_tb_rng          write_rng;
bit                 write_en_now         [       NT];
bit                 write_en_before      [       NT];
longint             write_en_from        [       NT];

// what the writer bus carried, per track since the last clear
bit                 wb_bits              [       NT] [$];
bit           [2:0] wb_codes             [       NT] [$];
longint             wb_cycles            [       NT] [$];
bit                 wb_gate_seen         [       NT];
int                 wb_gate_rises        [       NT];
int                 wb_gate_falls        [       NT];
bit                 wb_gate_last         [       NT];
int                 fd_wr                [NUM_LANES];
int                 fd_wb                [NUM_LANES];

// WRITE_EN of a track as the units see it in a cycle
function automatic bit write_enabled(int g, longint at_cycle);
  return (at_cycle >= write_en_from[g]) ? write_en_now[g] : write_en_before[g];
endfunction

function automatic int bus_slot(longint at_cycle);
  return position_of(at_cycle - reset_release);
endfunction

task automatic write_init();
  write_rng = new(64'(seed) * 4099 + 7);
  write_pause_permille = 0;
  for (int g = 0; g < NT; g++) begin
    write_queue[g].delete();
    write_sent[g] = 0;
    write_gap_from[g] = -1;
    write_gap_to[g] = -1;
    write_no_tlast[g] = 1'b0;
    write_en_now[g] = 1'b0;
    write_en_before[g] = 1'b0;
    write_en_from[g] = 0;
    wb_clear(g);
  end
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    fd_wr[lane] = 0;
    fd_wb[lane] = 0;
    if (dump_on) begin
      fd_wr[lane] = $fopen($sformatf("%s/wr_l%0d.txt", case_dir, lane), "w");
      fd_wb[lane] = $fopen($sformatf("%s/wb_l%0d.txt", case_dir, lane), "w");
    end
  end
endtask

function automatic void write_close();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (fd_wr[lane] != 0) $fclose(fd_wr[lane]);
    if (fd_wb[lane] != 0) $fclose(fd_wb[lane]);
  end
endfunction

function automatic void wb_clear(int g);
  wb_bits[g].delete();
  wb_codes[g].delete();
  wb_cycles[g].delete();
  wb_gate_rises[g] = 0;
  wb_gate_falls[g] = 0;
endfunction

// Bytes of one sector, the last with TLAST. A byte that the source already
// offers must stay on the bus until it is taken, so it becomes the first
// byte of the new data.
function automatic void write_load(int g, inout byte unsigned data[$]);
  if (wr_tvalid[g] && data.size() > 0) begin
    check(!wr_tlast[g], $sformatf("track %0d: new data while a TLAST byte is offered", g));
    data[0] = wr_tdata[g*8+:8];
  end
  write_queue[g] = data;
  write_sent[g]  = 0;
endfunction

// TRK_CTRL with WRITE_EN and the read-side bits the track runs with
task automatic write_enable(int g, bit on, bit arm = 1'b0, logic [31:0] read_bits = 32'h0);
  logic [31:0] ctrl = read_bits;
  ctrl[F_CTRL_WRITE_EN] = on;
  ctrl[F_CTRL_SECTOR_ARM] = arm;
  write_en_before[g] = write_enabled(g, cycle + 1);
  apb_write(track_addr(g, R_TRK_CTRL), ctrl);
  write_en_now[g]  = on;
  write_en_from[g] = write_effect_cycle();
endtask

// Source. A byte is offered until it is taken, and only then may the offer
// pause, so the AXI4-Stream hold rule is kept by construction.
always @(posedge clk) begin
  for (int g = 0; g < NT; g++) begin
    automatic int lane = g / TRACKS_PER_LANE;
    automatic bit taken = wr_tvalid[g] && wr_tready[g] && rst_n && !in_reset;
    if (dump_on && fd_wr[lane] != 0 && !in_reset && (wr_tvalid[g] || wr_tready[g]))
      $fdisplay(
          fd_wr[lane],
          "%0d %0d %0d %0d %0d %0d",
          cycle,
          g % TRACKS_PER_LANE,
          wr_tvalid[g],
          wr_tready[g],
          wr_tdata[g*8+:8],
          wr_tlast[g]
      );
    if (taken) begin
      write_sent[g]++;
      void'(write_queue[g].pop_front());
    end
    if (wr_tvalid[g] && !taken) continue;
    if (write_queue[g].size() == 0 || (cycle + 1 >= write_gap_from[g] && cycle + 1 <= write_gap_to[g])
        || (write_pause_permille > 0 && write_rng.below(
            1000
        ) < write_pause_permille)) begin
      wr_tvalid[g] <= 1'b0;
      wr_tdata[g*8+:8] <= 8'h0;
      wr_tlast[g] <= 1'b0;
    end else begin
      wr_tvalid[g] <= 1'b1;
      wr_tdata[g*8+:8] <= write_queue[g][0];
      wr_tlast[g] <= write_queue[g].size() == 1 && !write_no_tlast[g];
    end
  end
end

// Ready only in the cycle before the track's bus slot, never in reset and
// never while WRITE_EN is low as the units see it
always @(posedge clk) begin
  if (!in_reset) begin
    for (int g = 0; g < NT; g++) begin
      if (wr_tready[g]) begin
        check(bus_slot(cycle + 1) == g % TRACKS_PER_LANE, $sformatf(
              "track %0d: TREADY in cycle %0d, whose next bus slot is %0d",
              g,
              cycle,
              bus_slot(
                  cycle + 1
              )
              ));
        check(write_enabled(g, cycle), $sformatf(
              "track %0d: TREADY in cycle %0d with WRITE_EN low", g, cycle));
      end
    end
  end else if (reset_edges >= 2) begin
    check(wr_tready == '0, "TREADY while the block is in reset");
    check(wb_strobe == '0 && wb_gate == '0, "writer bus active while the block is in reset");
  end
end

// writer-bus capture
always @(posedge clk) begin
  if (!in_reset && !WriteFormatterBuilt) begin
    check(wr_tready == '0, "write data accepted, but the write formatter is not built");
    check(wb_strobe == '0 && wb_gate == '0 && wb_nrz == '0 && wb_track == '0,
          "writer bus active, but the write formatter is not built");
  end else if (!in_reset) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      automatic int slot = int'(wb_track[lane*2+:2]);
      automatic int g = lane * TRACKS_PER_LANE + slot;
      check(slot == bus_slot(cycle), $sformatf(
            "lane %0d: writer bus slot %0d in cycle %0d, expected %0d",
            lane,
            slot,
            cycle,
            bus_slot(
                cycle
            )
            ));
      if (!wb_strobe[lane])
        check(!wb_nrz[lane] && wb_precomp[lane*3+:3] == 0, $sformatf(
              "lane %0d: NRZ or precompensation without a strobe in cycle %0d", lane, cycle));
      if (wb_strobe[lane]) begin
        check(slot < TRACKS_PER_LANE, $sformatf("lane %0d: strobe of slot %0d", lane, slot));
        if (slot < TRACKS_PER_LANE) begin
          check(wb_gate[g], $sformatf("track %0d: strobe in cycle %0d with the gate low", g, cycle
                ));
          wb_bits[g].push_back(wb_nrz[lane]);
          wb_codes[g].push_back(wb_precomp[lane*3+:3]);
          wb_cycles[g].push_back(cycle);
        end
      end
      for (int s = 0; s < TRACKS_PER_LANE; s++) begin
        automatic int t = lane * TRACKS_PER_LANE + s;
        if (wb_gate[t] != wb_gate_last[t]) begin
          check(s == slot, $sformatf("track %0d: gate changes in the bus slot of %0d", t, slot));
          if (wb_gate[t]) begin
            check(wb_strobe[lane] && s == slot, $sformatf(
                  "track %0d: gate rises without a strobe in cycle %0d", t, cycle));
            wb_gate_rises[t]++;
          end else wb_gate_falls[t]++;
        end
        if (dump_on && fd_wb[lane] != 0 && s == slot
            && (wb_strobe[lane] || wb_gate[t] != wb_gate_last[t]))
          $fdisplay(
              fd_wb[lane],
              "%0d %0d %0d %0d %0d %0d",
              cycle,
              s,
              wb_strobe[lane],
              wb_nrz[lane],
              wb_precomp[lane*3+:3],
              wb_gate[t]
          );
        wb_gate_last[t] = wb_gate[t];
      end
    end
  end else begin
    for (int g = 0; g < NT; g++) wb_gate_last[g] = 1'b0;
  end
end

final write_close();
