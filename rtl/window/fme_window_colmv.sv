module fme_window_colmv
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  win_slot_t   [ SLOT_COUNT-1:0]                  slot_cfg,
    input  win_state_t  [ SLOT_COUNT-1:0]                  slot_state,
    input  logic        [QUEUE_DEPTH-1:0][     SLOT_W-1:0] queue_slot,
    input  logic        [QUEUE_DEPTH-1:0]                  queue_dep_ended,
    input  seq_t                                           head_seq,
    input  logic        [CTU_COUNT_W-1:0]                  head_idx,
    input  seq_t                                           tail_seq,
    input  logic                                           head_leave,
    input  seq_t                                           head_leave_seq,
    input  logic                                           head_colmv_use,
    input  logic                                           head_colmv_use_next,
    input  logic                                           head_done,
    output logic                                           colmv_req_valid,
    input  logic                                           colmv_req_taken,
    output rd_req_t                                        colmv_req,
    output fill_burst_t                                    colmv_burst,
    input  logic                                           colmv_beat_valid,
    input  logic                                           colmv_beat_entry,
    input  logic        [            3:0]                  colmv_beat_index,
    input  logic        [ AXI_DATA_W-1:0]                  colmv_beat_data,
    output logic                                           colmv_head_ready,
    output logic                                           colmv_next_ready,
    output mv_t         [  REF_COUNT-1:0][BLOCK_COUNT-1:0] colmv_head
);

  localparam int ENTRIES = 2;
  localparam int BEAT_BLOCKS = BLOCK_COUNT / MFIELD_BEATS;
  localparam int BEAT_VALUES = BEAT_BLOCKS * REF_COUNT * 2;
  localparam int BEAT_W = BEAT_VALUES * MV_W;
  localparam int SELECT_BLOCKS = 4;
  localparam int SELECT_COPIES = BLOCK_COUNT / SELECT_BLOCKS;

  typedef enum logic [1:0] {
    COLMV_IDLE,
    COLMV_LOAD,
    COLMV_START,
    COLMV_RUN
  } colmv_state_e;

  typedef struct packed {
    seq_t                   seq;
    logic [CTU_INDEX_W-1:0] index;
  } colmv_tag_t;

  colmv_state_e colmv_state_q;
  seq_t colmv_seq_q;
  // the head has left the reader's picture, as the walkers keep it
  logic colmv_left_q;
  logic [SLOT_W-1:0] colmv_slot_q;
  logic [CTU_COUNT_W-1:0] colmv_index_q;
  logic [CTU_COUNT_W-1:0] colmv_count_q;
  axi_addr_t colmv_base_q;
  axi_addr_t colmv_addr_q;
  logic colmv_dep_q;
  logic [SLOT_W-1:0] colmv_dep_slot_q;
  logic colmv_req_valid_q;
  rd_req_t colmv_req_q;
  fill_burst_t colmv_burst_q;

  logic [ENTRIES-1:0] entry_valid_q;
  logic [ENTRIES-1:0] entry_done_q;
  colmv_tag_t [ENTRIES-1:0] entry_tag_q;
  // the head has left the entry's picture, so the entry is stale whatever its number
  logic [ENTRIES-1:0] entry_left_q;
  logic [ENTRIES-1:0][MFIELD_BEATS-1:0][BEAT_W-1:0] entry_data_q;
  logic entry_write_q;
  logic entry_read_q;

  // slot and state are read a few fields at a time
  /* verilator lint_off UNUSEDSIGNAL */
  win_slot_t colmv_cfg;
  win_state_t colmv_dep_state;
  win_state_t colmv_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic colmv_has_pic;
  logic colmv_behind;
  logic colmv_leaving;
  seq_t colmv_seq_next;
  logic colmv_dep_ok;
  logic colmv_in_limit;
  logic colmv_raise;
  logic entry_stale;
  logic entry_pop;

  assign colmv_cfg = slot_cfg[colmv_slot_q];
  assign colmv_state = slot_state[colmv_slot_q];
  assign colmv_dep_state = slot_state[colmv_dep_slot_q];
  assign colmv_has_pic = (colmv_seq_q != tail_seq);
  assign colmv_behind = colmv_left_q;
  assign colmv_leaving = head_leave && (head_leave_seq == colmv_seq_q);
  // the next picture, or the head's once the reader's own has been left
  assign colmv_seq_next = colmv_behind ? head_seq : colmv_seq_q + 1'b1;
  assign colmv_in_limit = (colmv_index_q < colmv_count_q) &&
      (colmv_index_q < colmv_state.ctu_limit);
  assign colmv_dep_ok = !colmv_dep_q || queue_dep_ended[colmv_seq_q[QUEUE_INDEX_W-1:0]] ||
      colmv_dep_state.ended || (colmv_dep_state.ctus_acked > colmv_index_q);
  assign colmv_raise = (colmv_state_q == COLMV_RUN) && !colmv_req_valid_q && !colmv_behind &&
      colmv_in_limit && !entry_valid_q[entry_write_q] && colmv_dep_ok;

  // walker over the CTUs of pictures that use the field
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colmv_state_q <= COLMV_IDLE;
      colmv_seq_q <= '0;
      colmv_left_q <= 1'b0;
      colmv_slot_q <= '0;
      colmv_index_q <= '0;
      colmv_count_q <= '0;
      colmv_base_q <= '0;
      colmv_addr_q <= '0;
      colmv_dep_q <= 1'b0;
      colmv_dep_slot_q <= '0;
      colmv_req_valid_q <= 1'b0;
      colmv_req_q <= '0;
      colmv_burst_q <= '0;
    end else begin
      // Each move below to colmv_seq_next also sets the flag of the new picture. Only the
      // head's picture can be left in that cycle, and head_leave_seq is the head's.
      colmv_left_q <= colmv_left_q || colmv_leaving;

      unique case (colmv_state_q)
        COLMV_IDLE: begin
          if (colmv_behind) begin
            colmv_seq_q  <= colmv_seq_next;
            colmv_left_q <= head_leave;
          end else if (colmv_has_pic) begin
            colmv_slot_q  <= queue_slot[colmv_seq_q[QUEUE_INDEX_W-1:0]];
            colmv_state_q <= COLMV_LOAD;
          end
        end

        COLMV_LOAD: begin
          colmv_index_q <= '0;
          colmv_count_q <= colmv_cfg.ctu_count;
          colmv_base_q <= colmv_cfg.colmv_addr;
          colmv_dep_q <= colmv_cfg.dep_valid && colmv_cfg.dep_colmv;
          colmv_dep_slot_q <= colmv_cfg.dep_slot;
          if (colmv_cfg.colmv_use) begin
            colmv_state_q <= COLMV_START;
          end else begin
            colmv_seq_q   <= colmv_seq_next;
            colmv_left_q  <= colmv_behind && head_leave;
            colmv_state_q <= COLMV_IDLE;
          end
        end

        // the address counter loads from its own register, not from the slot table
        COLMV_START: begin
          colmv_addr_q  <= colmv_base_q;
          colmv_state_q <= COLMV_RUN;
        end

        COLMV_RUN: begin
          if (colmv_req_valid_q) begin
            if (colmv_req_taken) begin
              colmv_req_valid_q <= 1'b0;
              colmv_index_q <= colmv_index_q + 1'b1;
              colmv_addr_q <= colmv_addr_q + axi_addr_t'(MFIELD_CTU_BYTES);
            end
          end else if (colmv_behind || !colmv_in_limit) begin
            colmv_seq_q   <= colmv_seq_next;
            colmv_left_q  <= colmv_behind && head_leave;
            colmv_state_q <= COLMV_IDLE;
          end else if (colmv_raise) begin
            colmv_req_valid_q <= 1'b1;
            colmv_req_q.addr <= colmv_addr_q;
            colmv_req_q.len <= BURST_LEN_W'(MFIELD_BEATS - 1);
            colmv_burst_q <= '{
                slot: colmv_slot_q,
                ref_sel: 1'b0,
                colmv: 1'b1,
                entry: entry_write_q,
                pos: '0,
                col: '0,
                words: '0,
                item_end: 1'b1
            };
          end
        end

        default: colmv_state_q <= COLMV_IDLE;
      endcase
    end
  end

  // entries, oldest first
  // An entry not left names a picture in the queue, at or after the head.
  assign entry_stale = entry_left_q[entry_read_q] ||
      ((entry_tag_q[entry_read_q].seq == head_seq) &&
       (CTU_COUNT_W'(entry_tag_q[entry_read_q].index) < head_idx));
  assign entry_pop = entry_valid_q[entry_read_q] && entry_done_q[entry_read_q] &&
      (entry_stale || (head_done && head_colmv_use));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_done_q  <= '0;
      entry_tag_q   <= '0;
      entry_left_q  <= '0;
      entry_write_q <= 1'b0;
      entry_read_q  <= 1'b0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (head_leave && (head_leave_seq == entry_tag_q[entry].seq)) begin
          entry_left_q[entry] <= 1'b1;
        end
      end
      if (colmv_req_valid_q && colmv_req_taken) begin
        entry_valid_q[entry_write_q] <= 1'b1;
        entry_done_q[entry_write_q] <= 1'b0;
        entry_tag_q[entry_write_q] <= '{seq: colmv_seq_q, index: colmv_index_q[CTU_INDEX_W-1:0]};
        // a burst taken after the head left its picture fills a stale entry
        entry_left_q[entry_write_q] <= colmv_behind || colmv_leaving;
        entry_write_q <= !entry_write_q;
      end
      if (colmv_beat_valid && (colmv_beat_index == 4'hf)) begin
        entry_done_q[colmv_beat_entry] <= 1'b1;
      end
      if (entry_pop) begin
        entry_valid_q[entry_read_q] <= 1'b0;
        entry_read_q <= !entry_read_q;
      end
    end
  end

  // saturate each 16-bit component on arrival
  always_ff @(posedge clk) begin
    if (colmv_beat_valid) begin
      for (int value = 0; value < BEAT_VALUES; value++) begin
        logic signed [15:0] component;
        component = colmv_beat_data[value*16+:16];
        if (component > 16'sd511) begin
          entry_data_q[colmv_beat_entry][colmv_beat_index][value*MV_W+:MV_W] <= 10'sd511;
        end else if (component < -16'sd512) begin
          entry_data_q[colmv_beat_entry][colmv_beat_index][value*MV_W+:MV_W] <= -10'sd512;
        end else begin
          entry_data_q[colmv_beat_entry][colmv_beat_index][value*MV_W+:MV_W] <= component[MV_W-1:0];
        end
      end
    end
  end

  // head view
  assign colmv_head_ready = !head_colmv_use || (entry_valid_q[entry_read_q] &&
      entry_done_q[entry_read_q] && !entry_left_q[entry_read_q] &&
      (entry_tag_q[entry_read_q].seq == head_seq) &&
      (CTU_COUNT_W'(entry_tag_q[entry_read_q].index) == head_idx));

  // the next CTU of the same picture, so that its ready bit follows the done pulse at once
  assign colmv_next_ready = !head_colmv_use || (entry_valid_q[!entry_read_q] &&
      entry_done_q[!entry_read_q] && !entry_left_q[!entry_read_q] &&
      (entry_tag_q[!entry_read_q].seq == head_seq) &&
      (CTU_COUNT_W'(entry_tag_q[!entry_read_q].index) == head_idx + 1'b1));

  // field outputs
  // The outputs load the entry that the next cycle's ready bit describes, the next entry
  // in a cycle that pops the head, and the head's use of the field in the next cycle. Each group of four blocks keeps its own copy of the
  // entry select, because one select flop would drive every output bit.
  logic [SELECT_COPIES-1:0] select_q;
  mv_t [REF_COUNT-1:0][BLOCK_COUNT-1:0] colmv_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else if (entry_pop) begin
      select_q <= ~select_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colmv_out_q <= '0;
    end else begin
      for (int block = 0; block < BLOCK_COUNT; block++) begin
        logic entry;
        entry = select_q[block/SELECT_BLOCKS] ^ entry_pop;
        for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
          colmv_out_q[ref_index][block].valid <= head_colmv_use_next;
          colmv_out_q[ref_index][block].mvx <= head_colmv_use_next ?
              entry_data_q[entry][block/BEAT_BLOCKS]
                  [((block%BEAT_BLOCKS)*4+ref_index*2)*MV_W+:MV_W] : '0;
          colmv_out_q[ref_index][block].mvy <= head_colmv_use_next ?
              entry_data_q[entry][block/BEAT_BLOCKS]
                  [((block%BEAT_BLOCKS)*4+ref_index*2+1)*MV_W+:MV_W] : '0;
        end
      end
    end
  end

  assign colmv_head = colmv_out_q;

  assign colmv_req_valid = colmv_req_valid_q;
  assign colmv_req = colmv_req_q;
  assign colmv_burst = colmv_burst_q;

endmodule
