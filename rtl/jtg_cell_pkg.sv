package jtg_cell_pkg;

  import jtg_pkg::*;

  typedef logic [HeaderCheckBits-1:0] header_check_t;
  typedef logic [PrbsBits-1:0] prbs_state_t;
  typedef logic [CrcBits-1:0] crc32_t;
  typedef logic [BeatBits-1:0] beat_t;

  localparam header_check_t HeaderCheckPoly = 16'h1021;
  localparam header_check_t HeaderCheckInit = 16'hFFFF;
  localparam crc32_t Crc32Poly = 32'hEDB8_8320;
  localparam crc32_t Crc32Init = 32'hFFFF_FFFF;
  localparam crc32_t Crc32FinalXor = 32'hFFFF_FFFF;

  // header check
  // CRC-16/CCITT-FALSE over header bytes 0 to 20, byte 0 first and each byte
  // MSB first, with no reflection and no final XOR.
  function automatic header_check_t header_check(logic [HdrCheckedBytes*8-1:0] bytes);
    header_check_t crc;
    logic feedback;
    crc = HeaderCheckInit;
    for (int unsigned k = 0; k < HdrCheckedBytes; k++) begin
      for (int i = 7; i >= 0; i--) begin
        feedback = crc[HeaderCheckBits-1] ^ bytes[8*k+i];
        crc = {crc[HeaderCheckBits-2:0], 1'b0} ^ ({HeaderCheckBits{feedback}} & HeaderCheckPoly);
      end
    end
    return crc;
  endfunction

  // payload seed
  function automatic prbs_state_t prbs_seed(tag_t tag, seq_t seq);
    prbs_state_t state;
    state = {tag, (PrbsBits - TagBits)'(0)} ^ seq[PrbsBits-1:0] ^ {seq[SeqBits-1], (PrbsBits - 1)'(0)};
    return (state == '0) ? '1 : state;
  endfunction

  // PRBS31 in Fibonacci form
  // One step emits s[30] ^ s[27] and shifts it in at bit 0, so after 31 or more
  // steps the state is the last 31 outputs with the newest in bit 0. Bit i of
  // a beat is output i + 1 counted from the state passed in.
  function automatic beat_t prbs_beat(prbs_state_t state);
    prbs_state_t next;
    beat_t bits;
    next = state;
    for (int unsigned i = 0; i < BeatBits; i++) begin
      bits[i] = next[30] ^ next[27];
      next = {next[PrbsBits-2:0], bits[i]};
    end
    return bits;
  endfunction

  function automatic prbs_state_t prbs_advance(prbs_state_t state);
    prbs_state_t next;
    next = state;
    for (int unsigned i = 0; i < BeatBits; i++) begin
      next = {next[PrbsBits-2:0], next[30] ^ next[27]};
    end
    return next;
  endfunction

  // CRC-32 register update
  // These are zlib's crc32 without the initial value and final inversion:
  // start from Crc32Init and XOR the result with Crc32FinalXor. Byte 0 of the
  // data (data[7:0]) goes in first, LSB first. The update is linear, so
  // crc32_beat(crc, data) == crc_shift_beat(crc) ^ crc_contribution(data),
  // and the same split holds for the partial forms. The trailer carries the
  // final value LSB first, so it sits in the beat as crc[31:0] unchanged.
  function automatic crc32_t crc32_byte(crc32_t crc, logic [7:0] data);
    crc32_t next;
    next = crc ^ CrcBits'(data);
    for (int i = 0; i < 8; i++) begin
      next = (next >> 1) ^ ({CrcBits{next[0]}} & Crc32Poly);
    end
    return next;
  endfunction

  // first count bytes of a beat, count an elaboration constant
  function automatic crc32_t crc32_prefix(crc32_t crc, beat_t data, int unsigned count);
    crc32_t next;
    next = crc;
    for (int unsigned k = 0; k < count; k++) begin
      next = crc32_byte(next, data[8*k+:8]);
    end
    return next;
  endfunction

  function automatic crc32_t crc32_beat(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, BeatBytes);
  endfunction

  // first N bytes of a beat
  function automatic crc32_t crc32_bytes_0(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 0);
  endfunction

  function automatic crc32_t crc32_bytes_4(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 4);
  endfunction

  function automatic crc32_t crc32_bytes_8(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 8);
  endfunction

  function automatic crc32_t crc32_bytes_12(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 12);
  endfunction

  function automatic crc32_t crc32_bytes_16(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 16);
  endfunction

  function automatic crc32_t crc32_bytes_20(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 20);
  endfunction

  function automatic crc32_t crc32_bytes_24(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 24);
  endfunction

  function automatic crc32_t crc32_bytes_28(crc32_t crc, beat_t data);
    return crc32_prefix(crc, data, 28);
  endfunction

  // N taken from a signal, a multiple of four below 32
  // Every constant form is built and one is selected, which keeps the depth
  // of the update to one beat's worth. Any other nbytes leaves crc unchanged.
  function automatic crc32_t crc32_bytes(crc32_t crc, beat_t data, logic [4:0] nbytes);
    case (nbytes)
      5'd4: return crc32_bytes_4(crc, data);
      5'd8: return crc32_bytes_8(crc, data);
      5'd12: return crc32_bytes_12(crc, data);
      5'd16: return crc32_bytes_16(crc, data);
      5'd20: return crc32_bytes_20(crc, data);
      5'd24: return crc32_bytes_24(crc, data);
      5'd28: return crc32_bytes_28(crc, data);
      default: return crc;
    endcase
  endfunction

  // contribution and shift
  function automatic crc32_t crc_contribution(beat_t data);
    return crc32_beat('0, data);
  endfunction

  function automatic crc32_t crc_shift_beat(crc32_t crc);
    return crc32_beat(crc, '0);
  endfunction

  // nbytes as for crc32_bytes
  function automatic crc32_t crc_shift_bytes(crc32_t crc, logic [4:0] nbytes);
    return crc32_bytes(crc, '0, nbytes);
  endfunction

  function automatic crc32_t crc32_final(crc32_t crc);
    return crc ^ Crc32FinalXor;
  endfunction

endpackage
