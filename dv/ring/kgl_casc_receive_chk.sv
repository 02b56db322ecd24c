// Packets as the receiving chip sees them, classified by the receive rules, bound into the board link
module kgl_casc_receive_chk (
    input logic        clk,
    input logic [63:0] tdata,
    input logic        tvalid,
    input logic        tready,
    input logic        tlast
);

  localparam int TYPE_SINGLE = 1;
  localparam int TYPE_PROGRESS = 2;
  localparam int PACKET_BEATS = 2;
  localparam int SEQUENCE_MODULUS = 1 << 16;

  bit              active = 1'b0;
  int              peer_position = 0;
  int              num_blocks = 16;
  logic     [63:0] beats          [$];

  // Counts since start
  longint unsigned packets = 0;
  longint unsigned bad_packets = 0;
  longint unsigned foreign_singles = 0;
  longint unsigned good_singles = 0;
  longint unsigned good_progress = 0;
  longint unsigned start_packets = 0;
  longint unsigned lost = 0;
  bit              expected_known = 1'b0;
  int              expected = 0;

  // From the receiver's write that sets ENABLE
  function automatic void start(input int sender_position, input int blocks);
    active = 1'b1;
    peer_position = sender_position;
    num_blocks = blocks;
    beats.delete();
    packets = 0;
    bad_packets = 0;
    foreign_singles = 0;
    good_singles = 0;
    good_progress = 0;
    start_packets = 0;
    lost = 0;
    expected_known = 1'b0;
  endfunction

  function automatic void stop();
    active = 1'b0;
  endfunction

  function automatic logic [15:0] check_code(input logic [63:0] header, input logic [47:0] tail);
    logic [111:0] message;
    logic [ 15:0] crc;
    message = {header, tail};
    crc = 16'hFFFF;
    for (int i = 111; i >= 0; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ message[i]) ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic void packet();
    logic [63:0] header;
    logic [63:0] tail;
    int kind;
    int number;
    int missing;
    bit single;

    packets++;
    header = beats[0];
    tail = beats[beats.size()-1];
    kind = int'(header[63:60]);
    if (beats.size() != PACKET_BEATS || int'(header[59:56]) != PACKET_BEATS ||
        (kind != TYPE_SINGLE && kind != TYPE_PROGRESS) ||
        tail[63:48] != check_code(header, tail[47:0])) begin
      bad_packets++;
      return;
    end

    // Numbering of every good packet
    single = kind == TYPE_SINGLE;
    number = int'(header[55:40]);
    if (!expected_known || (!single && header[21])) begin
      if (!single) begin
        start_packets += longint'(header[21]);
      end
    end else begin
      missing = (number - expected + SEQUENCE_MODULUS) % SEQUENCE_MODULUS;
      lost += longint'(missing);
    end
    expected_known = 1'b1;
    expected = single ? (number + 1) % SEQUENCE_MODULUS : number;

    if (single) begin
      if (int'(header[39:34]) / num_blocks != peer_position) begin
        foreign_singles++;
      end else begin
        good_singles++;
      end
    end else begin
      good_progress++;
    end
  endfunction

  always @(posedge clk) begin
    if (tvalid && tready && active) begin
      beats.push_back(tdata);
      if (tlast) begin
        packet();
        beats.delete();
      end
    end
  end

endmodule

bind kgl_board_link kgl_casc_receive_chk u_receive_chk (
    .clk   (clk),
    .tdata (m_tdata),
    .tvalid(m_tvalid),
    .tready(m_tready),
    .tlast (m_tlast)
);
