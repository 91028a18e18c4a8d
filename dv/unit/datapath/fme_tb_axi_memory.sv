module fme_tb_axi_memory
  import fme_pkg::*;
#(
    parameter int READY_PERCENT = 70,
    parameter int RVALID_PERCENT = 75,
    parameter int B_DELAY_MAX = 12
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned     addr;
    int                  beats;
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic                err;
    longint unsigned     due;
  } response_t;

  logic [AXI_DATA_W-1:0] mem[longint unsigned];
  bit error_line[longint unsigned];
  bit error_write[longint unsigned][int];
  int line_writes[longint unsigned];
  int unsigned seed_state = 32'h1234_5678;
  longint unsigned cycle = 0;

  burst_t read_queue[$];
  burst_t write_queue[$];
  response_t responses[$];
  int read_beat = 0;
  int write_beat = 0;
  logic write_err = 1'b0;

  // write-response latency, B backpressure and the ready of AR, AW and W, plusargs
  // +write_latency=N, +write_response_percent=P and +ready_percent=P
  int write_latency = 0;
  int write_response_percent = 100;
  int ready_percent = READY_PERCENT;

  initial begin
    void'($value$plusargs("write_latency=%d", write_latency));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("write_response_percent=%d", write_response_percent));
  end

  int writes_seen = 0;
  int write_log_beats[$];
  longint unsigned write_log_addr[$];

  function automatic int unsigned random_word();
    return $urandom();
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // unwritten memory reads as a fixed function of the address
  function automatic logic [AXI_DATA_W-1:0] line(longint unsigned addr);
    logic [AXI_DATA_W-1:0] value;
    longint unsigned key;
    key = addr >> 5;
    if (mem.exists(key)) return mem[key];
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      value[32*word+:32] = 32'(key * 32'h9e37_79b1 + word * 32'h85eb_ca6b) ^ 32'(key >> 7);
    end
    return value;
  endfunction

  function automatic void write_line(longint unsigned addr, logic [AXI_DATA_W-1:0] value);
    mem[addr>>5] = value;
  endfunction

  function automatic void mark_error(longint unsigned addr);
    error_line[addr>>5] = 1'b1;
  endfunction

  // error on one write of a line only, counted from 1
  function automatic void mark_error_write(longint unsigned addr, int occurrence);
    error_write[addr>>5][occurrence] = 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      read_queue.delete();
      write_queue.delete();
      responses.delete();
      read_beat  = 0;
      write_beat = 0;
    end else begin
      cycle++;

      // address channels
      if (arvalid && arready) begin
        read_queue.push_back('{id: arid, addr: araddr, beats: int'(arlen) + 1});
      end
      if (awvalid && awready) begin
        write_queue.push_back('{id: awid, addr: awaddr, beats: int'(awlen) + 1});
        write_log_addr.push_back(awaddr);
        write_log_beats.push_back(int'(awlen) + 1);
      end
      arready <= chance(ready_percent);
      awready <= chance(ready_percent);

      // write data, matched to the oldest address
      if (wvalid && wready) begin
        burst_t head;
        longint unsigned line_key;
        if (write_queue.size() == 0) $fatal(1, "memory: W beat earlier its AW is not modelled");
        head = write_queue[0];
        write_line(head.addr + 32 * write_beat, wdata);
        if (error_line.exists((head.addr + 32 * write_beat) >> 5)) write_err = 1'b1;
        line_key = (head.addr + 32 * write_beat) >> 5;
        line_writes[line_key]++;
        if (error_write.exists(line_key) && error_write[line_key].exists(line_writes[line_key]))
          write_err = 1'b1;
        write_beat++;
        if (wlast != (write_beat == head.beats))
          $error("memory: wlast on beat %0d of %0d", write_beat, head.beats);
        if (write_beat == head.beats) begin
          responses.push_back('{id: head.id, err: write_err,
                              due: cycle + write_latency + $urandom_range(B_DELAY_MAX)});
          void'(write_queue.pop_front());
          write_beat = 0;
          write_err  = 1'b0;
          writes_seen++;
        end
      end
      wready <= chance(ready_percent) && (write_queue.size() > 0 || (awvalid && awready));

      // responses, in order for one ID and in any order across IDs
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && (write_response_percent >= 100 || chance(
              write_response_percent
          ))) begin
        int pick;
        pick = -1;
        for (int index = 0; index < responses.size(); index++) begin
          bit older_same_id;
          older_same_id = 1'b0;
          for (int earlier = 0; earlier < index; earlier++) begin
            if (responses[earlier].id == responses[index].id) older_same_id = 1'b1;
          end
          if (!older_same_id && responses[index].due <= cycle && (pick < 0 || chance(50)))
            pick = index;
        end
        if (pick >= 0) begin
          bvalid <= 1'b1;
          bid    <= responses[pick].id;
          bresp  <= responses[pick].err ? 2'b10 : 2'b00;
          responses.delete(pick);
        end
      end

      // read data in burst order
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if ((!rvalid || rready) && read_queue.size() > 0 && chance(RVALID_PERCENT)) begin
        burst_t head;
        longint unsigned beat_addr;
        head = read_queue[0];
        beat_addr = head.addr + 32 * read_beat;
        rvalid <= 1'b1;
        rid    <= head.id;
        rdata  <= line(beat_addr);
        rresp  <= error_line.exists(beat_addr >> 5) ? 2'b10 : 2'b00;
        rlast  <= (read_beat == head.beats - 1);
        read_beat++;
        if (read_beat == head.beats) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
      end
    end
  end

endmodule
