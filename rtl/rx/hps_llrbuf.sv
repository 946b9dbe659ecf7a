// Receive LLR buffer: two ping-pong banks of four read replicas each.
module hps_llrbuf
  import hps_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           hps_slot_if.sink                    slot_bus,
           hps_csr_if.llrbuf                   csr,
    input  logic                               s_axis_llr_tvalid,
    output logic                               s_axis_llr_tready,
    input  logic               [LlrTdataW-1:0] s_axis_llr_tdata,
    input  logic               [LlrTuserW-1:0] s_axis_llr_tuser,
    input  logic                               s_axis_llr_tlast,
           hps_llr_wr_if.sink                  loop_wr,
           hps_llr_rd_if.slave                 rd0,
           hps_llr_rd_if.slave                 rd1,
           hps_llr_rd_if.slave                 rd2,
           hps_llr_rd_if.slave                 rd3
);

  localparam int unsigned WordCountW = WordAddrW + 1;
  localparam int unsigned LaneW = 8;
  localparam int unsigned FirstBit = SlotW;

  // HELD BEAT
  // tready is a flop that is low in reset and then follows !held_q. A beat
  // that cannot be handled in its transfer cycle (a later slot, or a loopback
  // write on the write port) is kept here, and tready stays low until it has
  // been handled.
  logic tready_q;
  logic held_q;
  logic [SlotW-1:0] held_slot_q;
  logic held_first_q;
  logic held_last_q;
  logic [WordW-1:0] held_word_q;
  logic [WordW-1:0] port_word;

  assign s_axis_llr_tready = tready_q;

  always_comb begin
    for (int lane = 0; lane < LlrsPerWord; lane++) begin
      port_word[lane*ChLlrW+:ChLlrW] = s_axis_llr_tdata[lane*LaneW+:ChLlrW];
    end
  end

  // STREAM FRAMING
  logic beat_valid;
  logic [SlotW-1:0] beat_slot;
  logic beat_first;
  logic beat_last;
  logic [WordW-1:0] beat_word;
  logic signed [SlotW-1:0] beat_ahead;
  logic beat_future;
  logic beat_current;
  logic beat_take;
  logic beat_write;
  logic beat_drop;
  logic packet_open;
  logic [WordCountW-1:0] packet_word;

  assign beat_valid = held_q || (s_axis_llr_tvalid && s_axis_llr_tready);
  assign beat_slot = held_q ? held_slot_q : s_axis_llr_tuser[SlotW-1:0];
  assign beat_first = held_q ? held_first_q : s_axis_llr_tuser[FirstBit];
  assign beat_last = held_q ? held_last_q : s_axis_llr_tlast;
  assign beat_word = held_q ? held_word_q : port_word;

  assign beat_ahead = slot_diff(beat_slot, slot_bus.slot);
  assign beat_future = slot_bus.slot_loaded && (beat_ahead > 0);
  assign beat_current = slot_bus.slot_loaded && (beat_ahead == 0);
  assign beat_take = beat_valid && !loop_wr.valid && !beat_future;
  assign beat_write = beat_take && beat_current
      && (beat_first || (packet_open && !packet_word[WordAddrW]));
  assign beat_drop = beat_take && !beat_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
      held_q   <= 1'b0;
    end else begin
      tready_q <= !(beat_valid && !beat_take);
      held_q   <= beat_valid && !beat_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!held_q) begin
      held_slot_q  <= s_axis_llr_tuser[SlotW-1:0];
      held_first_q <= s_axis_llr_tuser[FirstBit];
      held_last_q  <= s_axis_llr_tlast;
      held_word_q  <= port_word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      packet_word <= '0;
    end else begin
      if (slot_bus.slot_start) begin
        packet_open <= 1'b0;
      end
      if (beat_take && beat_current) begin
        if (beat_first) begin
          packet_open <= !beat_last;
          packet_word <= WordCountW'(1);
        end else begin
          if (beat_last) begin
            packet_open <= 1'b0;
          end
          if (beat_write) begin
            packet_word <= packet_word + WordCountW'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.llr_drop <= 1'b0;
    end else begin
      csr.llr_drop <= beat_drop;
    end
  end

  // WRITE PORT
  // Loopback writes are never refused, and a stream beat is held instead.
  logic write_valid_q;
  logic write_bank_q;
  logic [WordAddrW-1:0] write_addr_q;
  logic [WordW-1:0] write_data_q;

  assign loop_wr.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= loop_wr.valid || beat_write;
    end
  end

  always_ff @(posedge clk) begin
    write_bank_q <= slot_bus.fill_bank;
    if (loop_wr.valid) begin
      write_addr_q <= loop_wr.addr;
      write_data_q <= loop_wr.data;
    end else begin
      write_addr_q <= beat_first ? '0 : packet_word[WordAddrW-1:0];
      write_data_q <= beat_word;
    end
  end

  // READ PORTS
  logic [LlrReadPorts-1:0] read_en;
  logic [LlrReadPorts-1:0] read_bank;
  logic [LlrReadPorts-1:0][WordAddrW-1:0] read_addr;
  logic [LlrReadPorts-1:0] read_bank_q;
  logic [LlrReadPorts-1:0] read_en_q;
  logic [LlrReadPorts-1:0] read_en_qq;
  logic [LlrReadPorts-1:0] word_valid;
  logic [LlrReadPorts-1:0] word_valid_q;
  logic [LlrReadPorts-1:0] word_valid_qq;
  logic [LlrReadPorts-1:0][WordW-1:0] read_data_q;

  assign read_en   = {rd3.en, rd2.en, rd1.en, rd0.en};
  assign read_bank = {rd3.bank, rd2.bank, rd1.bank, rd0.bank};
  assign read_addr = {rd3.addr, rd2.addr, rd1.addr, rd0.addr};

  hps_llrbuf_valid u_valid (
      .clk            (clk),
      .rst_n          (rst_n),
      .set_en         (write_valid_q),
      .set_bank       (write_bank_q),
      .set_addr       (write_addr_q),
      .bank_clear     (slot_bus.slot_start),
      .bank_clear_bank(slot_bus.fill_bank),
      .range_clear    (loop_wr.clear_valid),
      .range_bank     (loop_wr.clear_bank),
      .range_first    (loop_wr.clear_first),
      .range_last     (loop_wr.clear_last),
      .lookup_bank    (read_bank),
      .lookup_addr    (read_addr),
      .lookup_valid   (word_valid)
  );

  // RAM REPLICAS
  logic [BankNum-1:0][LlrReadPorts-1:0][WordW-1:0] ram_rdata;

  for (genvar bank = 0; bank < BankNum; bank++) begin : g_bank
    logic bank_write;
    assign bank_write = write_valid_q && (write_bank_q == bank[0]);

    for (genvar port = 0; port < LlrReadPorts; port++) begin : g_replica
      logic ram_en;
      logic [WordAddrW-1:0] ram_addr;
      assign ram_en   = bank_write || (read_en[port] && (read_bank[port] == bank[0]));
      assign ram_addr = bank_write ? write_addr_q : read_addr[port];

      hps_ram_sp #(
          .Depth(BankWords),
          .Width(WordW)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (bank_write),
          .addr (ram_addr),
          .wdata(write_data_q),
          .rdata(ram_rdata[bank][port])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_en_q  <= '0;
      read_en_qq <= '0;
    end else begin
      read_en_q  <= read_en;
      read_en_qq <= read_en_q;
    end
  end

  always_ff @(posedge clk) begin
    read_bank_q   <= read_bank;
    word_valid_q  <= word_valid;
    word_valid_qq <= word_valid_q;
    for (int port = 0; port < LlrReadPorts; port++) begin
      read_data_q[port] <= word_valid_q[port] ? ram_rdata[read_bank_q[port]][port] : '0;
    end
  end

  assign rd0.data_valid = read_en_qq[0];
  assign rd1.data_valid = read_en_qq[1];
  assign rd2.data_valid = read_en_qq[2];
  assign rd3.data_valid = read_en_qq[3];
  assign rd0.word_valid = word_valid_qq[0];
  assign rd1.word_valid = word_valid_qq[1];
  assign rd2.word_valid = word_valid_qq[2];
  assign rd3.word_valid = word_valid_qq[3];
  assign rd0.data = read_data_q[0];
  assign rd1.data = read_data_q[1];
  assign rd2.data = read_data_q[2];
  assign rd3.data = read_data_q[3];

endmodule
