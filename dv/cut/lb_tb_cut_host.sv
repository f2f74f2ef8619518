// Host link receiver and command executor in the half-rate domain. The
// receiver hunts for a 32-bit sync word, then takes a header, a payload and a
// CRC-16, and queues frames whose device ID and CRC match. The executor
// writes and reads core registers through a toggle handshake, writes the
// half-domain configuration through a 5-to-32 decoder, and unlocks writes
// when a payload matches the session key.
// Register groups are passed whole, and each block reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module lb_tb_cut_host
  import lb_tb_cut_pkg::*;
(
    // Assertions only
    input logic clk,
    input logic rst_n,
    input logic checks_off,

    input lb_tb_half_in_t   half_in,
    input lb_tb_core_port_t core_port,
    input logic             reply_taken,

    input  lb_tb_rx_t                          rx_q,
    input  lb_tb_command_t  [NUM_COMMANDS-1:0] command_q,
    input  lb_tb_exec_t                        exec_q,
    input  lb_tb_cfg_half_t                    cfg_q,
    output lb_tb_rx_t                          rx_d,
    output lb_tb_command_t  [NUM_COMMANDS-1:0] command_d,
    output lb_tb_exec_t                        exec_d,
    output lb_tb_cfg_half_t                    cfg_d
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [5:0] LAST_WORD_BIT = 6'd31;
  localparam logic [5:0] LAST_CRC_BIT = 6'd15;

  logic                      bit_valid;
  logic [              31:0] shifted;
  logic [         CRC_W-1:0] crc_next;
  logic                      frame_ok;
  logic [ COMMAND_PTR_W-1:0] queue_used;
  logic                      queue_full;
  logic                      queue_empty;
  logic                      push;
  logic                      pop;
  logic                      ack_edge;
  logic                      half_write;
  // Words 19 to 31 of the half-domain page are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_HALF_WORDS-1:0] half_select;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        WORD_W-1:0] data;
  logic [   CORE_ADDR_W-1:0] addr;

  assign bit_valid = half_in.rx_valid;
  assign shifted = {rx_q.shift[30:0], half_in.rx_bit};
  assign crc_next = {rx_q.crc[CRC_W-2:0], 1'b0}
      ^ ((rx_q.crc[CRC_W-1] ^ half_in.rx_bit) ? CRC_POLY : '0);
  assign frame_ok = (rx_q.crc == rx_q.crc_rx) && (rx_q.header[31:8] == DEVICE_ID);

  // Command queue occupancy
  assign queue_used = exec_q.write_ptr - exec_q.read_ptr;
  assign queue_full = (queue_used == COMMAND_PTR_W'(NUM_COMMANDS));
  assign queue_empty = (queue_used == '0);
  assign push = (rx_q.state == RX_CHECK) && frame_ok && !queue_full;
  assign pop = (exec_q.state == EXEC_IDLE) && !queue_empty;

  // Receiver
  always_comb begin
    rx_d = rx_q;
    if (bit_valid) rx_d.shift = shifted;
    rx_d.sync_hit = (rx_q.shift == SYNC_WORD);

    // Link supervision
    if (bit_valid) begin
      rx_d.silence = '0;
    end else if (rx_q.silence != '1) begin
      rx_d.silence = rx_q.silence + 1'b1;
    end
    rx_d.link_active = (rx_q.silence < cfg_q.link_timeout);

    case (rx_q.state)
      RX_HUNT: begin
        if (rx_q.sync_hit) begin
          rx_d.bit_count = '0;
          rx_d.crc = '1;
          rx_d.state = RX_HEADER;
        end
      end
      RX_HEADER, RX_PAYLOAD: begin
        if (bit_valid) begin
          rx_d.bit_count = rx_q.bit_count + 1'b1;
          rx_d.crc = crc_next;
          if (rx_q.bit_count == LAST_WORD_BIT) begin
            rx_d.bit_count = '0;
            if (rx_q.state == RX_HEADER) begin
              rx_d.header = shifted;
              rx_d.state  = RX_PAYLOAD;
            end else begin
              rx_d.payload = shifted;
              rx_d.state   = RX_CRC;
            end
          end
        end
      end
      RX_CRC: begin
        if (bit_valid) begin
          rx_d.bit_count = rx_q.bit_count + 1'b1;
          if (rx_q.bit_count == LAST_CRC_BIT) begin
            rx_d.crc_rx = shifted[CRC_W-1:0];
            rx_d.state  = RX_CHECK;
          end
        end
      end
      RX_CHECK: begin
        if (!frame_ok) begin
          if (rx_q.crc != rx_q.crc_rx) begin
            rx_d.crc_errors = rx_q.crc_errors + 1'b1;
          end else begin
            rx_d.id_errors = rx_q.id_errors + 1'b1;
          end
        end else if (queue_full) begin
          rx_d.drops = rx_q.drops + 1'b1;
        end else begin
          rx_d.frames_ok = rx_q.frames_ok + 1'b1;
        end
        if (frame_ok) begin
          if (rx_q.quality != '1) rx_d.quality = rx_q.quality + 1'b1;
        end else begin
          rx_d.quality = rx_q.quality >> 1;
        end
        rx_d.state = RX_HUNT;
      end
      default: rx_d.state = RX_HUNT;
    endcase
  end

  // Command queue
  always_comb begin
    command_d = command_q;
    if (push) begin
      command_d[exec_q.write_ptr[COMMAND_PTR_W-2:0]] = {
        rx_q.header[OPCODE_W-1:0], rx_q.payload[KEY_W-1:0]
      };
    end
  end

  // Executor
  assign ack_edge = exec_q.ack_sync[2] ^ exec_q.ack_sync[1];
  assign data = exec_q.current.payload[WORD_W-1:0];
  assign addr = exec_q.current.payload[KEY_W-1:KEY_W-CORE_ADDR_W];
  assign half_write = (exec_q.state == EXEC_DECODE) && (exec_q.current.opcode == OP_HALF_WRITE)
      && exec_q.unlocked;
  assign half_select = half_write ? (NUM_HALF_WORDS'(1) << addr[HALF_ADDR_W-1:0]) : '0;

  always_comb begin
    exec_d = exec_q;
    exec_d.ack_sync = {exec_q.ack_sync[1:0], core_port.read_ack};
    if (push) exec_d.write_ptr = exec_q.write_ptr + 1'b1;
    if (reply_taken) exec_d.reply_valid = 1'b0;

    case (exec_q.state)
      EXEC_IDLE: begin
        if (pop) begin
          exec_d.current = command_q[exec_q.read_ptr[COMMAND_PTR_W-2:0]];
          exec_d.read_ptr = exec_q.read_ptr + 1'b1;
          exec_d.command_count = exec_q.command_count + 1'b1;
          exec_d.state = EXEC_DECODE;
        end
      end
      EXEC_DECODE: begin
        exec_d.state = EXEC_IDLE;
        if (exec_q.current.opcode == OP_WRITE && exec_q.unlocked) begin
          exec_d.write_addr   = addr;
          exec_d.write_data   = data;
          exec_d.write_toggle = !exec_q.write_toggle;
        end else if (exec_q.current.opcode == OP_READ) begin
          exec_d.read_addr = addr[STATUS_IDX_W-1:0];
          exec_d.read_toggle = !exec_q.read_toggle;
          exec_d.read_timer = '0;
          exec_d.state = EXEC_READ;
        end else if (exec_q.current.opcode == OP_UNLOCK) begin
          exec_d.unlocked = (exec_q.current.payload == cfg_q.session_key);
          if (exec_q.current.payload != cfg_q.session_key) begin
            exec_d.key_failures = exec_q.key_failures + 1'b1;
          end
        end else if (exec_q.current.opcode == OP_LOCK) begin
          exec_d.unlocked = 1'b0;
        end
      end
      EXEC_READ: begin
        exec_d.read_timer = exec_q.read_timer + 1'b1;
        if (ack_edge) begin
          exec_d.reply = core_port.read_data;
          exec_d.reply_valid = 1'b1;
          exec_d.state = EXEC_IDLE;
        end else if (exec_q.read_timer == '1) begin
          exec_d.read_timeouts = exec_q.read_timeouts + 1'b1;
          exec_d.state = EXEC_IDLE;
        end
      end
      default: exec_d.state = EXEC_IDLE;
    endcase
  end

  // Half-domain configuration words
  always_comb begin
    cfg_d = cfg_q;
    if (half_select[0]) cfg_d.session_key[15:0] = data;
    if (half_select[1]) cfg_d.session_key[23:16] = data[7:0];
    if (half_select[2]) cfg_d.rtc_alarm[15:0] = data;
    if (half_select[3]) cfg_d.rtc_alarm[31:16] = data;
    if (half_select[4]) cfg_d.schedule[15:0] = data;
    if (half_select[5]) cfg_d.schedule[31:16] = data;
    if (half_select[6]) cfg_d.dose_limit[15:0] = data;
    if (half_select[7]) cfg_d.dose_limit[23:16] = data[7:0];
    if (half_select[8]) cfg_d.battery_low = data[LEVEL_W-1:0];
    if (half_select[9]) cfg_d.battery_critical = data[LEVEL_W-1:0];
    if (half_select[10]) cfg_d.battery_eol = data[LEVEL_W-1:0];
    if (half_select[11]) cfg_d.temp_warn = data[LEVEL_W-1:0];
    if (half_select[12]) cfg_d.temp_shutdown = data[LEVEL_W-1:0];
    if (half_select[13]) cfg_d.beacon_period[15:0] = data;
    if (half_select[14]) cfg_d.beacon_period[23:16] = data[7:0];
    if (half_select[15]) cfg_d.telemetry_ctrl = data[7:0];
    if (half_select[16]) cfg_d.sleep_delay[15:0] = data;
    if (half_select[17]) cfg_d.sleep_delay[23:16] = data[7:0];
    if (half_select[18]) cfg_d.link_timeout = data;
  end

`ifndef SYNTHESIS
`ifndef __ICARUS__
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      queue_used <= COMMAND_PTR_W'(NUM_COMMANDS));
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) push |-> !queue_full);
  a_rx_state :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      rx_q.state inside {RX_HUNT, RX_HEADER, RX_PAYLOAD, RX_CRC, RX_CHECK});
  a_exec_state :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      exec_q.state inside {EXEC_IDLE, EXEC_DECODE, EXEC_READ});
`endif
`endif

endmodule
