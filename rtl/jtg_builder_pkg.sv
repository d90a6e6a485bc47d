package jtg_builder_pkg;

  import jtg_pkg::*;
  import jtg_cell_pkg::*;

  // The cell codes are linear over GF(2). These functions turn the reference
  // forms of jtg_cell_pkg into constant matrices at elaboration, one row per
  // output bit, so that every output is a single flat XOR of the inputs its
  // row selects. Synthesis does not flatten the bit-serial reference loops
  // into balanced trees on its own.

  localparam int unsigned CrcInBits = CrcBits + BeatBits;
  localparam int unsigned HeaderCheckInBits = HdrCheckedBytes * 8;
  localparam int unsigned TrailerBytes = CrcBits / 8;
  localparam int unsigned TrailerSlots = BeatBytes / TrailerBytes;
  localparam int unsigned TrailerSlotBits = $clog2(TrailerSlots);

  typedef logic [TrailerSlotBits-1:0] trailer_slot_t;

  typedef logic [CrcBits-1:0][CrcInBits-1:0] crc_beat_rows_t;
  typedef logic [CrcBits-1:0][BeatBits-1:0] crc_data_rows_t;
  typedef logic [CrcBits-1:0][CrcBits-1:0] crc_shift_rows_t;
  typedef logic [TrailerSlots-1:0][CrcBits-1:0][CrcBits-1:0] crc_shift_set_t;
  typedef logic [CrcBits-1:0][PrbsBits-1:0] prbs_crc_rows_t;
  typedef logic [TrailerSlots-1:0][CrcBits-1:0][PrbsBits-1:0] prbs_crc_set_t;
  typedef logic [BeatBits-1:0][PrbsBits-1:0] prbs_beat_rows_t;
  typedef logic [PrbsBits-1:0][PrbsBits-1:0] prbs_advance_rows_t;
  typedef logic [HeaderCheckBits-1:0][HeaderCheckInBits-1:0] header_check_rows_t;

  // register through zero bytes
  function automatic crc32_t crc_zero_bytes(crc32_t crc, int unsigned count);
    crc32_t next;
    next = crc;
    for (int unsigned k = 0; k < count; k++) begin
      next = crc32_byte(next, 8'h00);
    end
    return next;
  endfunction

  // register from data bytes 0 to count - 1 of a beat
  function automatic crc32_t crc_first_bytes(crc32_t crc, beat_t data, int unsigned count);
    crc32_t next;
    next = crc;
    for (int unsigned k = 0; k < count; k++) begin
      next = crc32_byte(next, data[8*k+:8]);
    end
    return next;
  endfunction

  // contribution of each data bit of a beat
  // Bit b of byte k enters at byte k and is then shifted through the
  // remaining 31 - k bytes, so the columns are built from the last byte back.
  function automatic logic [BeatBits-1:0][CrcBits-1:0] crc_data_columns();
    logic [BeatBits-1:0][CrcBits-1:0] columns;
    crc32_t value;
    for (int unsigned b = 0; b < 8; b++) begin
      value = crc32_byte('0, 8'(1 << b));
      for (int k = BeatBytes - 1; k >= 0; k--) begin
        columns[8*k+b] = value;
        value = crc32_byte(value, 8'h00);
      end
    end
    return columns;
  endfunction

  // crc32_beat(crc, data) with the input {crc, data}
  function automatic crc_beat_rows_t crc_beat_rows();
    crc_beat_rows_t rows;
    logic [BeatBits-1:0][CrcBits-1:0] data_columns;
    crc32_t column;
    data_columns = crc_data_columns();
    for (int unsigned i = 0; i < CrcInBits; i++) begin
      if (i < BeatBits) begin
        column = data_columns[i];
      end else begin
        column = crc_zero_bytes(crc32_t'(1) << (i - BeatBits), BeatBytes);
      end
      for (int unsigned j = 0; j < CrcBits; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  // contribution of a whole beat followed by count zero bytes
  function automatic crc_data_rows_t crc_data_shift_rows(int unsigned count);
    crc_data_rows_t rows;
    logic [BeatBits-1:0][CrcBits-1:0] data_columns;
    crc32_t column;
    data_columns = crc_data_columns();
    for (int unsigned i = 0; i < BeatBits; i++) begin
      column = crc_zero_bytes(data_columns[i], count);
      for (int unsigned j = 0; j < CrcBits; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  function automatic crc_shift_rows_t crc_shift_rows(int unsigned count);
    crc_shift_rows_t rows;
    crc32_t column;
    for (int unsigned i = 0; i < CrcBits; i++) begin
      column = crc_zero_bytes(crc32_t'(1) << i, count);
      for (int unsigned j = 0; j < CrcBits; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  // shifts by first + 4 s zero bytes, one per trailer slot s
  function automatic crc_shift_set_t crc_shift_set(int unsigned first);
    crc_shift_set_t set;
    crc32_t column;
    for (int unsigned i = 0; i < CrcBits; i++) begin
      column = crc_zero_bytes(crc32_t'(1) << i, first);
      for (int unsigned s = 0; s < TrailerSlots; s++) begin
        for (int unsigned j = 0; j < CrcBits; j++) begin
          set[s][j][i] = column[j];
        end
        column = crc_zero_bytes(column, TrailerBytes);
      end
    end
    return set;
  endfunction

  function automatic prbs_beat_rows_t prbs_beat_rows();
    prbs_beat_rows_t rows;
    beat_t column;
    for (int unsigned i = 0; i < PrbsBits; i++) begin
      column = prbs_beat(prbs_state_t'(1) << i);
      for (int unsigned j = 0; j < BeatBits; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  function automatic prbs_advance_rows_t prbs_advance_rows();
    prbs_advance_rows_t rows;
    prbs_state_t column;
    for (int unsigned i = 0; i < PrbsBits; i++) begin
      column = prbs_advance(prbs_state_t'(1) << i);
      for (int unsigned j = 0; j < PrbsBits; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  // contribution of the first count bytes of the beat a state generates
  function automatic prbs_crc_rows_t prbs_crc_rows(int unsigned count);
    prbs_crc_rows_t rows;
    crc32_t column;
    for (int unsigned i = 0; i < PrbsBits; i++) begin
      column = crc_first_bytes('0, prbs_beat(prbs_state_t'(1) << i), count);
      for (int unsigned j = 0; j < CrcBits; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  // contribution of the beat a state generates and the first 4 s bytes of
  // the beat after it
  function automatic prbs_crc_set_t prbs_tail_set();
    prbs_crc_set_t set;
    crc32_t column;
    beat_t following;
    for (int unsigned i = 0; i < PrbsBits; i++) begin
      column = crc_first_bytes('0, prbs_beat(prbs_state_t'(1) << i), BeatBytes);
      following = prbs_beat(prbs_advance(prbs_state_t'(1) << i));
      for (int unsigned s = 0; s < TrailerSlots; s++) begin
        for (int unsigned j = 0; j < CrcBits; j++) begin
          set[s][j][i] = column[j];
        end
        column = crc_first_bytes(column, following >> (8 * TrailerBytes * s), TrailerBytes);
      end
    end
    return set;
  endfunction

  // header check is affine: header_check(0) plus these rows
  function automatic header_check_rows_t header_check_rows();
    header_check_rows_t rows;
    header_check_t base;
    header_check_t column;
    base = header_check('0);
    for (int unsigned i = 0; i < HeaderCheckInBits; i++) begin
      column = header_check(HeaderCheckInBits'(1) << i) ^ base;
      for (int unsigned j = 0; j < HeaderCheckBits; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  localparam header_check_t HeaderCheckBase = header_check('0);

  // shared maps, evaluated once for every instance
  localparam crc_beat_rows_t CrcBeatRows = crc_beat_rows();
  localparam crc_data_rows_t HeaderTailRows = crc_data_shift_rows(
      TrailerBytes * (TrailerSlots - 1)
  );
  localparam crc32_t HeaderTailInit = crc_zero_bytes(
      Crc32Init, BeatBytes + TrailerBytes * (TrailerSlots - 1)
  );
  localparam crc_shift_set_t BeatTrailerShiftSet = crc_shift_set(BeatBytes);
  localparam crc_shift_set_t TrailerShiftSet = crc_shift_set(TrailerBytes);
  localparam prbs_crc_rows_t FirstPayloadRows = prbs_crc_rows(TrailerBytes * (TrailerSlots - 1));
  localparam prbs_crc_set_t PayloadTailSet = prbs_tail_set();
  localparam prbs_beat_rows_t PrbsBeatRows = prbs_beat_rows();
  localparam prbs_advance_rows_t PrbsAdvanceRows = prbs_advance_rows();
  localparam header_check_rows_t HeaderCheckRows = header_check_rows();

  // byte enables of the low count bytes
  function automatic logic [KeepBits-1:0] low_bytes(logic [$clog2(KeepBits):0] count);
    logic [KeepBits-1:0] keep;
    for (int unsigned k = 0; k < KeepBits; k++) begin
      keep[k] = (k < count);
    end
    return keep;
  endfunction

  function automatic beat_t keep_to_mask(logic [KeepBits-1:0] keep);
    beat_t mask;
    for (int unsigned k = 0; k < KeepBits; k++) begin
      mask[8*k+:8] = {8{keep[k]}};
    end
    return mask;
  endfunction

endpackage
