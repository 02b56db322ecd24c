// Packets that one chip sends on its cascade port, checked against the packet rules
module kgl_casc_monitor #(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] tdata,
    input logic        tvalid,
    input logic        tready,
    input logic        tlast,

    // Time base count of the sending chip, from its model
    input longint count
);

  localparam int TYPE_SINGLE = 1;
  localparam int TYPE_PROGRESS = 2;
  localparam int PACKET_BEATS = 2;
  localparam int SEQUENCE_MODULUS = 1 << 16;
  localparam longint TIME_MODULUS = longint'(1) << 54;
  localparam int MESSAGE_LIMIT = 20;

  // After a sync a progress packet decided before it may still come
  localparam int RESTART_CYCLES = 32;

  string           name = "";
  int              position = 0;
  bit              active = 1'b0;
  int              errors = 0;
  longint unsigned singles = 0;
  longint unsigned progress_packets = 0;
  longint unsigned numbers_skipped = 0;
  longint unsigned idle_progress = 0;
  int              digest = -1;
  longint          largest_lag = 0;

  logic     [63:0] beats            [$];
  bit              expected_known = 1'b0;
  int              expected = 0;
  bit              numbered = 1'b0;
  bit              progress_known = 1'b0;
  longint          last_progress = 0;
  bit              single_known = 1'b0;
  longint          last_single_time = 0;
  int              last_single_block = 0;
  int              restart_left = 0;

  function automatic void error(input string text);
    errors++;
    if (errors <= MESSAGE_LIMIT) begin
      $display("error: %s: %s", name, text);
    end
  endfunction

  // From the write that sets ENABLE: numbers start at 0 and START is set
  function automatic void start(input int chip_position);
    position = chip_position;
    active = 1'b1;
    expected_known = 1'b1;
    expected = 0;
    numbered = 1'b0;
    progress_known = 1'b0;
    single_known = 1'b0;
    beats.delete();
  endfunction

  function automatic void stop();
    active = 1'b0;
  endfunction

  // An accepted sync loads the time base, so the order of times starts again
  function automatic void restart();
    progress_known = 1'b0;
    single_known = 1'b0;
    restart_left = RESTART_CYCLES;
  endfunction

  function automatic longint time_difference(input longint a, input longint b);
    longint difference;
    difference = (a - b) & (TIME_MODULUS - 1);
    if (difference >= TIME_MODULUS / 2) begin
      difference -= TIME_MODULUS;
    end
    return difference;
  endfunction

  // CRC-16, polynomial 0x1021, initial value 0xFFFF, from bit 63 of the header
  // down to bit 0 of the last beat, the check field left out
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

  function automatic void numbering(input int number, input bit single);
    int missing;
    if (expected_known) begin
      missing = (number - expected + SEQUENCE_MODULUS) % SEQUENCE_MODULUS;
      numbers_skipped += longint'(missing);
      if (missing != 0) begin
        numbered = 1'b1;
      end
    end
    expected_known = 1'b1;
    expected = single ? (number + 1) % SEQUENCE_MODULUS : number;
    if (single) begin
      numbered = 1'b1;
    end
  endfunction

  function automatic void packet();
    logic [63:0] header;
    logic [63:0] tail;
    int kind;
    int length;
    int number;
    longint stamp;

    header = beats[0];
    tail = beats[beats.size()-1];
    kind = int'(header[63:60]);
    length = int'(header[59:56]);
    number = int'(header[55:40]);
    stamp = longint'({header[5:0], tail[47:0]});

    if (beats.size() != PACKET_BEATS || length != PACKET_BEATS ||
        (kind != TYPE_SINGLE && kind != TYPE_PROGRESS)) begin
      error($sformatf("packet of %0d beats, header %016h", beats.size(), header));
      return;
    end
    if (tail[63:48] != check_code(header, tail[47:0])) begin
      error($sformatf("check code %04h, expected %04h, header %016h", tail[63:48], check_code(
                      header, tail[47:0]), header));
    end

    if (kind == TYPE_SINGLE) begin
      int block;
      block = int'(header[39:34]);
      singles++;
      if (block / int'(NUM_BLOCKS) != position) begin
        error($sformatf("single of block %0d from position %0d", block, position));
      end
      if (header[25]) begin
        error($sformatf("reserved flag set, header %016h", header));
      end
      if (progress_known && time_difference(stamp, last_progress) <= 0) begin
        error($sformatf("single at %0d not after the progress %0d", stamp, last_progress));
      end
      if (single_known && (time_difference(stamp, last_single_time) < 0 ||
                           time_difference(stamp, last_single_time) == 0 &&
                           block <= last_single_block)) begin
        error($sformatf("single of block %0d at %0d after block %0d at %0d", block, stamp,
                        last_single_block, last_single_time));
      end
      single_known = 1'b1;
      last_single_time = stamp;
      last_single_block = block;
      numbering(number, 1'b1);
    end else begin
      progress_packets++;
      if (header[20:6] != '0) begin
        error($sformatf("reserved bits set, header %016h", header));
      end
      if (int'(header[22]) != position) begin
        error($sformatf("progress packet names position %0d", header[22]));
      end
      numbering(number, 1'b0);
      if (header[21] != !numbered) begin
        error($sformatf("START %0b with %0s single numbered, header %016h", header[21],
                        numbered ? "a" : "no", header));
      end
      if (progress_known && time_difference(stamp, last_progress) < 0) begin
        error($sformatf("progress %0d after %0d", stamp, last_progress));
      end
      if (restart_left == 0) begin
        progress_known = 1'b1;
        last_progress  = stamp;

        // How far the progress sent lags the sender's horizon, in samples
        if (time_difference(64 * (count - 256), stamp) / 64 > largest_lag) begin
          largest_lag = time_difference(64 * (count - 256), stamp) / 64;
        end
      end
      digest = int'(header[39:24]);
      if (header[23]) begin
        idle_progress++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (restart_left > 0) begin
      restart_left--;
    end
    if (!rst_n) begin
      beats.delete();
    end else if (tvalid && tready && active) begin
      beats.push_back(tdata);
      if (tlast || beats.size() > PACKET_BEATS) begin
        packet();
        beats.delete();
      end
    end
  end

endmodule
