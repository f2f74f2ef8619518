// Telemetry in the half-rate domain. Detection events from the core are
// synchronized by their toggle and queued with their timestamp, stream
// snapshots are double-buffered, and a serial transmitter sends read replies,
// events, stream words and periodic beacons as 48-bit frames with a CRC-16.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_telem
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_event_log_t              log_q,
    input lb_tb_stream_t                 stream_q,
    input lb_tb_exec_t                   exec_q,
    input lb_tb_cfg_half_t               cfg_q,
    input logic             [TIME_W-1:0] seconds,

    input  lb_tb_event_queue_t                  queue_q,
    input  lb_tb_event_t       [NUM_EVENTS-1:0] event_q,
    input  lb_tb_tx_t                           tx_q,
    input  lb_tb_stream_half_t                  buffer_q,
    output lb_tb_event_queue_t                  queue_d,
    output lb_tb_event_t       [NUM_EVENTS-1:0] event_d,
    output lb_tb_tx_t                           tx_d,
    output lb_tb_stream_half_t                  buffer_d,
    output logic                                reply_taken
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [7:0] FRAME_MARK = 8'hA5;
  localparam logic [5:0] LAST_DATA_BIT = 6'(TX_W - 1);
  localparam logic [5:0] LAST_CRC_BIT = 6'(CRC_W - 1);
  localparam logic [5:0] LAST_GAP_BIT = 6'd7;
  localparam logic [1:0] SOURCE_BEACON = 2'd0;
  localparam logic [1:0] SOURCE_REPLY = 2'd1;
  localparam logic [1:0] SOURCE_EVENT = 2'd2;
  localparam logic [1:0] SOURCE_STREAM = 2'd3;

  logic                                                        event_new;
  logic         [EVENT_PTR_W-1:0]                              used;
  logic                                                        full;
  logic                                                        empty;
  logic                                                        snap_new;
  logic                                                        send_event;
  logic                                                        send_stream;
  logic                                                        crc_bit;
  logic         [      CRC_W-1:0]                              crc_next;
  lb_tb_event_t                                                head;
  logic         [ NUM_STREAM-1:0][NUM_SENSE-1:0][SAMPLE_W-1:0] buffer;
  logic         [  NUM_SENSE-1:0][ SAMPLE_W-1:0]               stream_words;
  logic         [ NUM_STREAM-1:0]                              stream_valid;

  // Event queue
  assign event_new = queue_q.event_sync[2] ^ queue_q.event_sync[1];
  assign used = queue_q.write_ptr - queue_q.read_ptr;
  assign full = (used == EVENT_PTR_W'(NUM_EVENTS));
  assign empty = (used == '0);
  assign head = event_q[queue_q.read_ptr[EVENT_PTR_W-2:0]];

  assign buffer = buffer_q.buffer;
  assign stream_valid = buffer_q.valid;
  assign stream_words = buffer[buffer_q.read_sel];
  assign snap_new = buffer_q.snap_sync[2] ^ buffer_q.snap_sync[1];

  assign send_event = !empty && cfg_q.telemetry_ctrl[1];
  assign send_stream = stream_valid[buffer_q.read_sel] && cfg_q.telemetry_ctrl[0];
  assign reply_taken = (tx_q.state == TX_IDLE) && exec_q.reply_valid;

  always_comb begin
    queue_d = queue_q;
    event_d = event_q;
    queue_d.event_sync = {queue_q.event_sync[1:0], log_q.event_toggle};
    if (event_new) begin
      if (!full) begin
        event_d[queue_q.write_ptr[EVENT_PTR_W-2:0]] = {log_q.event_code, log_q.last_event};
        queue_d.write_ptr = queue_q.write_ptr + 1'b1;
      end else if (queue_q.overflow != '1) begin
        if (queue_q.overflow == '0) queue_d.overflow_stamp = seconds;
        queue_d.overflow = queue_q.overflow + 1'b1;
      end
    end
    if ((tx_q.state == TX_IDLE) && !exec_q.reply_valid && send_event) begin
      queue_d.read_ptr = queue_q.read_ptr + 1'b1;
    end
  end

  // Stream double buffer
  always_comb begin
    logic [NUM_STREAM-1:0][NUM_SENSE-1:0][SAMPLE_W-1:0] next_buffer;
    logic [NUM_STREAM-1:0]                              valid;

    buffer_d = buffer_q;
    next_buffer = buffer;
    valid = stream_valid;
    buffer_d.snap_sync = {buffer_q.snap_sync[1:0], stream_q.snap_toggle};
    if (snap_new) begin
      if (valid[buffer_q.write_sel] && (buffer_q.overruns != '1)) begin
        buffer_d.overruns = buffer_q.overruns + 1'b1;
      end
      next_buffer[buffer_q.write_sel] = stream_q.snapshot;
      valid[buffer_q.write_sel] = 1'b1;
      buffer_d.write_sel = !buffer_q.write_sel;
      buffer_d.frame_seq = buffer_q.frame_seq + 1'b1;
      buffer_d.age = '0;
    end else if (buffer_q.age != '1) begin
      buffer_d.age = buffer_q.age + 1'b1;
    end
    if ((tx_q.state == TX_IDLE) && !exec_q.reply_valid && !send_event && send_stream) begin
      buffer_d.word_sel = buffer_q.word_sel + 1'b1;
      if (buffer_q.word_sel == '1) begin
        valid[buffer_q.read_sel] = 1'b0;
        buffer_d.read_sel = !buffer_q.read_sel;
      end
    end
    buffer_d.buffer = next_buffer;
    buffer_d.valid  = valid;
  end

  // Transmitter
  assign crc_bit  = tx_q.shift[TX_W-1];
  assign crc_next = {tx_q.crc[CRC_W-2:0], 1'b0} ^ ((tx_q.crc[CRC_W-1] ^ crc_bit) ? CRC_POLY : '0);

  always_comb begin
    tx_d = tx_q;

    // Beacon timer, off while its period is zero
    if (tx_q.beacon_timer == '0) begin
      tx_d.beacon_timer = cfg_q.beacon_period;
      if (cfg_q.beacon_period != '0) tx_d.beacon = 1'b1;
    end else begin
      tx_d.beacon_timer = tx_q.beacon_timer - 1'b1;
    end

    case (tx_q.state)
      TX_IDLE: begin
        tx_d.bit_count = '0;
        tx_d.crc = '1;
        if (exec_q.reply_valid) begin
          tx_d.shift  = {FRAME_MARK, 8'h01, 16'h0000, exec_q.reply};
          tx_d.source = SOURCE_REPLY;
          tx_d.state  = TX_DATA;
        end else if (send_event) begin
          tx_d.shift  = {FRAME_MARK, head};
          tx_d.source = SOURCE_EVENT;
          tx_d.state  = TX_DATA;
        end else if (send_stream) begin
          tx_d.shift = {
            FRAME_MARK,
            6'b000011,
            buffer_q.word_sel,
            8'h00,
            stream_words[2*buffer_q.word_sel+1],
            stream_words[2*buffer_q.word_sel]
          };
          tx_d.source = SOURCE_STREAM;
          tx_d.state = TX_DATA;
        end else if (tx_q.beacon) begin
          tx_d.shift  = {FRAME_MARK, 8'h00, tx_q.packet_count, 16'h0000};
          tx_d.source = SOURCE_BEACON;
          tx_d.beacon = 1'b0;
          tx_d.state  = TX_DATA;
        end
      end
      TX_DATA: begin
        tx_d.tx_bit = tx_q.shift[TX_W-1];
        tx_d.shift = {tx_q.shift[TX_W-2:0], 1'b0};
        tx_d.crc = crc_next;
        tx_d.bit_count = tx_q.bit_count + 1'b1;
        if (tx_q.bit_count == LAST_DATA_BIT) begin
          tx_d.bit_count = '0;
          tx_d.shift = {crc_next, {(TX_W - CRC_W) {1'b0}}};
          tx_d.state = TX_CRC;
        end
      end
      TX_CRC: begin
        tx_d.tx_bit = tx_q.shift[TX_W-1];
        tx_d.shift = {tx_q.shift[TX_W-2:0], 1'b0};
        tx_d.bit_count = tx_q.bit_count + 1'b1;
        if (tx_q.bit_count == LAST_CRC_BIT) begin
          tx_d.bit_count = '0;
          tx_d.state = TX_GAP;
        end
      end
      TX_GAP: begin
        tx_d.tx_bit = 1'b1;
        tx_d.bit_count = tx_q.bit_count + 1'b1;
        if (tx_q.bit_count == LAST_GAP_BIT) begin
          tx_d.packet_count = tx_q.packet_count + 1'b1;
          tx_d.state = TX_IDLE;
        end
      end
      default: tx_d.state = TX_IDLE;
    endcase
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      used <= EVENT_PTR_W'(NUM_EVENTS));
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      tx_q.state == TX_IDLE && !exec_q.reply_valid && send_event |-> !empty);
  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      tx_q.state == TX_DATA |-> tx_q.bit_count <= LAST_DATA_BIT);
`endif
`endif

endmodule
