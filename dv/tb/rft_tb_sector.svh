// Sector formatter: the channel bits of one sector and its codewords

class rft_tb_sector;
  // layout
  int        preamble_len;
  bit [ 3:0] preamble_word;
  bit [31:0] sync_pattern;
  int        sync_len;
  int        train_len;
  int        codewords;
  int        resync_every;
  bit [31:0] resync_pattern;
  int        resync_len;
  int        postamble_len;
  int        odd_parity_row;
  bit [31:0] resync_flips;
  bit [62:0] given          [$];

  // content
  bit        bits           [$];
  bit [63:0] words          [$];
  int        word_start     [$];
  int        sync_start;
  int        train_start;
  int        resync_start   [$];
  int        resync_row     [$];

  function new();
    preamble_len = 64;
    preamble_word = 4'b1100;
    sync_pattern = 32'hB4D2_8E5A;
    sync_len = 32;
    train_len = 0;
    codewords = 4;
    resync_every = 0;
    resync_pattern = 32'h0;
    resync_len = 32;
    postamble_len = 160;
    odd_parity_row = -1;
    resync_flips = 0;
  endfunction

  // training burst, a maximal-length x^7 + x^6 + 1 sequence from all ones
  function bit train_bit(int index);
    bit [6:0] lfsr = 7'h7F;
    bit       out;
    for (int i = 0; i <= index; i++) begin
      out  = lfsr[6];
      lfsr = {lfsr[5:0], lfsr[6] ^ lfsr[5]};
    end
    return out;
  endfunction

  function void push_mark(bit [31:0] pattern, int length);
    for (int i = length - 1; i >= 0; i--) bits.push_back(pattern[i]);
  endfunction

  function void build(rft_tb_rng rng);
    bit [63:0] word;
    bits.delete();
    words.delete();
    word_start.delete();
    resync_start.delete();
    resync_row.delete();

    for (int i = 0; i < preamble_len; i++) bits.push_back(preamble_word[3-i%4]);
    sync_start = bits.size();
    push_mark(sync_pattern, sync_len);
    train_start = bits.size();
    for (int i = 0; i < train_len; i++) bits.push_back(train_bit(i));

    for (int row = 0; row < codewords; row++) begin
      if (resync_every > 0 && row > 0 && row % resync_every == 0) begin
        resync_start.push_back(bits.size());
        resync_row.push_back(row);
        push_mark(resync_pattern, resync_len);
        if (resync_flips[resync_start.size()-1]) corrupt(resync_start[$], resync_len);
      end
      word = (row < given.size()) ? {1'b0, given[row]} : {rng.next64()};
      word[63] = ^word[62:0] ^ (row == odd_parity_row);
      words.push_back(word);
      word_start.push_back(bits.size());
      for (int i = 0; i < 64; i++) bits.push_back(word[i]);
    end

    for (int i = 0; i < postamble_len; i++) bits.push_back(preamble_word[3-i%4]);
  endfunction

  // Every fourth bit of a mark inverted, which puts it beyond the search
  // tolerances of the tests
  function void corrupt(int start, int length);
    for (int i = 0; i < length; i += 4) bits[start+i] = !bits[start+i];
  endfunction

  // Payloads of a write stream, read least significant bit first, 63 bits
  // to a codeword. A stream that ends early leaves zeros.
  function void give_stream(byte unsigned data[$]);
    given.delete();
    for (int row = 0; row < codewords; row++) begin
      bit [62:0] payload = 0;
      for (int i = 0; i < 63; i++) begin
        int index = 63 * row + i;
        if (index / 8 < data.size()) payload[i] = data[index/8][index%8];
      end
      given.push_back(payload);
    end
  endfunction

  // bit position of codeword bit within the sector
  function int position(int row, int bit_index);
    return word_start[row] + bit_index;
  endfunction
endclass
