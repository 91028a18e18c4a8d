package fme_window_pkg;

  import fme_pkg::*;

  // picture queue
  localparam int SEQ_W = 4;
  localparam int QUEUE_DEPTH = SLOT_COUNT;
  localparam int QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);

  // full-resolution ring
  localparam int FULL_RING_ROWS = 272;
  localparam int FULL_RING_UNITS = FULL_RING_ROWS / 4;
  localparam int FULL_ROW_W = $clog2(FULL_RING_ROWS);
  localparam int FULL_BASE_W = $clog2(FULL_RING_ROWS / 8);
  localparam int FULL_BANKS = 8;
  localparam int FULL_BANK_W = 3;
  localparam int FULL_READ_WORDS = 6;
  localparam int WORD_SAMPLES = 16;
  localparam int WORD_W = WORD_SAMPLES * SAMPLE_W;
  localparam int FULL_LEFT_REACH = FULL_ROW_SAMPLES - 1;
  localparam int FULL_BUFFER_BEATS = 64;

  // The reader is held for one cycle once a waiting word has lost its bank this many cycles
  // running. The refinement reads a patch in one run of 22 rows, one fewer, so the search
  // itself is never held.
  localparam int FULL_DRAIN_WAIT = DEC_TILE + 2 * REFINE_RADIUS + 1;

  // words of one CTU column, and a word count that holds any picture row
  localparam int CTU_WORDS = CTU_SIZE / WORD_SAMPLES;
  localparam int ROW_WORDS_W = PIC_DIM_W - $clog2(WORD_SAMPLES) + 1;

  // ring bank addresses, wide enough for any picture width the geometry fields hold
  localparam int FULL_ADDR_W = $clog2(
      FULL_RING_ROWS * (2 ** PIC_DIM_W) / (WORD_SAMPLES * FULL_BANKS)
  );
  localparam int DEC_ADDR_W = $clog2((2 ** PIC_DIM_W) / WORD_SAMPLES);

  // decimated ring, words of four columns by four rows
  localparam int DEC_RING_ROWS = 64;
  localparam int DEC_GROUP_ROWS = 4;
  localparam int DEC_BANKS = DEC_RING_ROWS / DEC_GROUP_ROWS;
  localparam int DEC_BANK_W = $clog2(DEC_BANKS);
  localparam int DEC_READ_GROUPS = 7;
  localparam int DEC_TILE_SLOTS = DEC_RING_ROWS / DEC_TILE;
  localparam int DEC_BASE_W = $clog2(DEC_TILE_SLOTS);
  localparam int DEC_BUFFER_TILES = 2;

  // The decimated reader is held for one cycle once a tile has written nothing for this many
  // cycles running. The coarse search reads one ring at most 270 cycles without a break, in
  // nine back-to-back passes of 30 columns at a range below 8 decimated columns, so the
  // search itself is never held.
  localparam int DEC_DRAIN_WAIT =
      (RANGE_Y_MAX / 8 + 1) * (2 * (DEC_TILE / 2 - 1) + DEC_TILE) + 1;

  // decimated words of one tile row written a cycle, one a group of banks
  localparam int DEC_GROUPS = DEC_TILE / DEC_GROUP_ROWS;

  // register stages from a bank decision to the macro, one in the control and one in a ring
  localparam int WRITE_STAGES = 2;

  // request entries of each read client's arbiter
  localparam int ARB_ENTRIES = 2;

  // ring positions of a walker, in units of either ring
  localparam int RING_POS_W = $clog2(FULL_RING_UNITS);

  // fill order reach, in CTU columns either side
  localparam int FULL_GATE_REACH = 3;
  localparam int DEC_GATE_REACH = 2;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CTU_COORD_W-1:0] coord_t;
  typedef logic [WORD_W-1:0] word_t;

  // one item of a ring's fill order, or the last one known written
  typedef struct packed {
    logic   valid;
    seq_t   seq;
    coord_t step;
    coord_t col;
  } fill_pos_t;

  // what the landing side needs to place the beats of one burst
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic                  ref_sel;
    logic                  colmv;
    logic                  entry;
    logic [RING_POS_W-1:0] pos;
    coord_t                col;
    logic [2:0]            words;
    logic                  item_end;
  } fill_burst_t;

  // fields of a picture slot that the window reads
  typedef struct packed {
    logic [PIC_DIM_W-1:0]                 width;
    logic [PIC_DIM_W-1:0]                 height;
    logic [REF_COUNT-1:0]                 ref_use;
    logic                                 colmv_use;
    logic [REF_COUNT-1:0][AXI_ADDR_W-1:0] ref_luma_addr;
    logic [REF_COUNT-1:0][AXI_ADDR_W-1:0] ref_dec_addr;
    axi_addr_t                            colmv_addr;
    logic [CTU_COORD_W-1:0]               ctu_cols;
    logic [CTU_COORD_W-1:0]               ctu_rows;
    logic [CTU_COUNT_W-1:0]               ctu_count;
    logic                                 dep_valid;
    logic [SLOT_W-1:0]                    dep_slot;
    logic [REF_COUNT-1:0]                 dep_ref_dec;
    logic                                 dep_colmv;
  } win_slot_t;

  // progress fields of a picture slot, one cycle behind the job unit
  typedef struct packed {
    logic                   busy;
    logic [CTU_COUNT_W-1:0] ctu_limit;
    logic [CTU_COUNT_W-1:0] ctus_acked;
    logic                   ended;
  } win_state_t;

  // one cycle's command to one bank
  typedef struct packed {
    logic                   en;
    logic                   we;
    logic [FULL_ADDR_W-1:0] addr;
  } full_bank_cmd_t;

  typedef struct packed {
    logic                  en;
    logic                  we;
    logic [DEC_ADDR_W-1:0] addr;
  } dec_bank_cmd_t;

  // one full-resolution word waiting for its bank
  typedef struct packed {
    word_t                  data;
    logic [FULL_BANK_W-1:0] bank;
    logic [FULL_ADDR_W-1:0] addr;
    logic                   item_end;
  } full_write_t;

  // a strictly before b, for sequence numbers less than half the range apart
  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t distance;
    distance = b - a;
    return (distance != '0) && !distance[SEQ_W-1];
  endfunction

  // position a at or past position b in fill order
  function automatic logic pos_covers(fill_pos_t a, fill_pos_t b);
    if (!a.valid || !b.valid) begin
      return 1'b0;
    end
    if (a.seq != b.seq) begin
      return seq_before(b.seq, a.seq);
    end
    return (a.step > b.step) || ((a.step == b.step) && (a.col >= b.col));
  endfunction

  // the other fields of the slot belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic win_slot_t slot_fields(slot_t slot);
    return '{
        width: slot.cfg.width,
        height: slot.cfg.height,
        ref_use: slot.ref_use,
        colmv_use: slot.colmv_use,
        ref_luma_addr: slot.ref_luma_addr,
        ref_dec_addr: slot.ref_dec_addr,
        colmv_addr: slot.colmv_addr,
        ctu_cols: slot.ctu_cols,
        ctu_rows: slot.ctu_rows,
        ctu_count: slot.ctu_count,
        dep_valid: slot.dep_valid,
        dep_slot: slot.dep_slot,
        dep_ref_dec: slot.dep_ref_dec,
        dep_colmv: slot.dep_colmv
    };
  endfunction

  function automatic win_state_t state_fields(slot_state_t state);
    return '{
        busy: state.busy,
        ctu_limit: state.ctu_limit,
        ctus_acked: state.ctus_acked,
        ended: state.ended
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ten significant bits of each 16-bit sample of a beat
  function automatic word_t beat_samples(logic [AXI_DATA_W-1:0] data);
    word_t samples;
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      samples[i*SAMPLE_W+:SAMPLE_W] = data[i*16+:SAMPLE_W];
    end
    return samples;
  endfunction

endpackage
