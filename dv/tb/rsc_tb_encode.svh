// Reference encoder for ENCODE jobs

// CRC register over a bit sequence, starting at all ones
function automatic logic [31:0] crc_run(bit bits[$], int unsigned length, logic [31:0] poly);
  logic [31:0] mask = (length == 32) ? 32'hffff_ffff : ((32'h1 << length) - 1);
  logic [31:0] r = mask;
  foreach (bits[i]) begin
    bit feedback = bits[i] ^ r[length-1];
    r = ((r << 1) & mask) ^ (feedback ? (poly & mask) : 32'h0);
  end
  return r;
endfunction

// Follow the edge leaving a state with a given input bit
function automatic int edge_from(logic [10:0] rows[$], int unsigned states, int unsigned state, bit m);
  for (int e = 0; e < 2 * states; e++) begin
    if (rows[e][10:7] == state && rows[e][2] == m) return e;
  end
  return -1;
endfunction

// Tail edge: the one ending in (state << 1) mod M, valid for tables in shift-register numbering
function automatic int tail_edge(logic [10:0] rows[$], int unsigned states, int unsigned state);
  for (int e = 0; e < 2 * states; e++) begin
    if (rows[e][10:7] == state && rows[e][6:3] == ((state << 1) % states)) return e;
  end
  return -1;
endfunction

// Frame bits as sent to the modulator: marker, bit 63 first, then the inner code bits
function automatic void encode_frame(slot_t cfg, logic [63:0] words[$], logic [10:0] outer[$], int unsigned nu_outer,
                                     logic [10:0] inner[$], int unsigned nu_inner, logic [63:0] marker,
                                     output bit frame[$]);
  bit u[$];
  bit v[$];
  int unsigned crc_length = crc_bits(cfg.crc_len);
  int unsigned outer_states = 1 << nu_outer;
  int unsigned inner_states = 1 << nu_inner;
  int unsigned state = 0;
  int unsigned n;
  logic [31:0] crc;

  // Assemble data and CRC
  for (int unsigned i = 0; i < cfg.k - crc_length; i++) u.push_back(words[i/64][i%64]);
  if (crc_length != 0) begin
    crc = crc_run(u, crc_length, cfg.crc_poly);
    for (int unsigned i = 0; i < crc_length; i++) u.push_back(crc[crc_length-1-i]);
  end

  // Run the outer code with its tail and puncture
  for (int unsigned step = 0; step < cfg.k + TAIL_STEPS; step++) begin
    int e = (step < cfg.k) ? edge_from(outer, outer_states, state, u[step]) : tail_edge(outer, outer_states, state);
    int unsigned phase = 2 * (step % cfg.period);
    if (e < 0) begin
      fail($sformatf("reference encoder: no outer edge from state %0d at step %0d", state, step));
      return;
    end
    if (cfg.mask[phase]) v.push_back(outer[e][1]);
    if (cfg.mask[phase+1]) v.push_back(outer[e][0]);
    state = outer[e][6:3];
  end
  n = v.size();

  // Interleave and run the inner code
  frame.delete();
  for (int i = MARKER_LEN - 1; i >= 0; i--) frame.push_back(marker[i]);
  state = 0;
  for (longint unsigned i = 0; i < n; i++) begin
    longint unsigned p = (longint'(cfg.f1) * i + longint'(cfg.f2) * i * i) % n;
    int e = edge_from(inner, inner_states, state, v[p]);
    if (e < 0) begin
      fail($sformatf("reference encoder: no inner edge from state %0d at position %0d", state, i));
      return;
    end
    frame.push_back(inner[e][0]);
    state = inner[e][6:3];
  end
endfunction

// Fill an ENCODE job's source words with random data, high bits of the last word zero
function automatic void fill_source(ref job_t job, output logic [63:0] words[$]);
  int unsigned bits = slots[job.slot].k - crc_bits(slots[job.slot].crc_len);
  words.delete();
  for (int unsigned i = 0; i < (bits + 63) / 64; i++) begin
    logic [63:0] word = {$urandom, $urandom};
    if (i == (bits - 1) / 64 && bits % 64 != 0) word &= (64'h1 << (bits % 64)) - 1;
    words.push_back(word);
    mem.poke(job.in_addr + 64'(8 * i), word);
  end
endfunction

// Compare one received modulator frame with the reference
function automatic void check_frame(int unsigned index, bit expected[$], bit error_flag, string what);
  int unsigned wrong = 0;
  int first = -1;
  if (index >= sink.frames()) begin
    fail($sformatf("%s: modulator frame %0d not received", what, index));
    return;
  end
  if (sink.frame_error[index] != error_flag)
    fail($sformatf("%s: frame %0d tuser %0d, expected %0d", what, index, sink.frame_error[index], error_flag));
  if (error_flag) return;
  if (sink.frame_length(index) != expected.size()) begin
    fail($sformatf("%s: frame %0d has %0d bits, expected %0d", what, index, sink.frame_length(index), expected.size()));
    return;
  end
  foreach (expected[i]) begin
    if (sink.frame_bit(index, i) != expected[i]) begin
      if (first < 0) first = i;
      wrong++;
    end
  end
  if (wrong != 0) fail($sformatf("%s: frame %0d differs in %0d bits, first at bit %0d", what, index, wrong, first));
  else note($sformatf("%s: frame %0d matches the reference encoder (%0d bits)", what, index, expected.size()));
endfunction
