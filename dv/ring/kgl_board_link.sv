// Board link between the two chips: serializer, trace and deserializer in one direction
module kgl_board_link (
    input logic clk,

    // From the sending chip
    input  logic [63:0] s_tdata,
    input  logic        s_tvalid,
    input  logic        s_tlast,
    output logic        s_tready,

    // To the receiving chip
    output logic [63:0] m_tdata,
    output logic        m_tvalid,
    output logic        m_tlast,
    input  logic        m_tready
);

  // 10 Gb/s carries 156.25 M beats/s, 25 beats in every 72 cycles at 450 MHz
  localparam int BEAT_CREDIT = 25;
  localparam int BEAT_COST = 72;
  localparam int MAX_CREDIT = 2 * BEAT_COST;
  localparam int MAX_LATENCY = 100;

  // The deserializer holds this many beats before its flow control stops the sender
  localparam int DEPTH = 256;

  typedef struct {
    logic [63:0]     data;
    bit              last;
    longint unsigned due;
  } beat_t;

  // Settings
  int              latency = MAX_LATENCY;
  int              jitter = 0;
  int              stall_percent = 0;
  int              stall_length = 1;
  bit              hold_input = 1'b0;
  bit              hold_output = 1'b0;
  int              data_error_ppm = 0;
  int              corrupt_beats = 0;
  int              cut_packets = 0;
  int              join_packets = 0;

  // State and counts
  beat_t           flight            [$];
  int              credit = 0;
  int              stall_left = 0;
  longint unsigned cycle = 0;
  longint unsigned last_due = 0;
  longint unsigned beats_in = 0;
  longint unsigned beats_out = 0;
  longint unsigned packets_out = 0;
  longint unsigned data_errors = 0;
  longint unsigned cuts = 0;
  longint unsigned joins = 0;

  initial begin
    s_tready = 1'b0;
    m_tvalid = 1'b0;
    m_tdata  = '0;
    m_tlast  = 1'b0;
  end

  // Latency and its jitter are clamped to the board's 100 cycles
  function automatic void set_latency(input int cycles, input int spread);
    latency = cycles > MAX_LATENCY ? MAX_LATENCY : (cycles < 1 ? 1 : cycles);
    jitter  = latency + spread > MAX_LATENCY ? MAX_LATENCY - latency : spread;
  endfunction

  function automatic void set_stalls(input int percent, input int length);
    stall_percent = percent;
    stall_length  = length < 1 ? 1 : length;
  endfunction

  // Corruption of one beat on its way in; the packet count follows the damaged tlast
  function automatic beat_t damage(input beat_t beat);
    int bit_index;
    bit_index = $urandom_range(63);
    if (data_error_ppm > 0 && $urandom_range(999_999) < data_error_ppm || corrupt_beats > 0) begin
      if (corrupt_beats > 0) begin
        corrupt_beats--;
      end
      beat.data[bit_index] = !beat.data[bit_index];
      data_errors++;
    end
    if (!beat.last && cut_packets > 0) begin
      cut_packets--;
      beat.last = 1'b1;
      cuts++;
    end else if (beat.last && join_packets > 0) begin
      join_packets--;
      beat.last = 1'b0;
      joins++;
    end
    return beat;
  endfunction

  always @(posedge clk) begin
    beat_t  beat;
    longint unsigned due;

    cycle++;

    // Transfers of this cycle
    if (m_tvalid && m_tready) begin
      void'(flight.pop_front());
      beats_out++;
      if (m_tlast) begin
        packets_out++;
      end
    end
    if (s_tvalid && s_tready) begin
      due = cycle + longint'(latency) + longint'($urandom_range(jitter));
      if (due <= last_due) begin
        due = last_due + 1;
      end
      last_due = due;
      beat.data = s_tdata;
      beat.last = s_tlast;
      beat.due = due;
      flight.push_back(damage(beat));
      credit -= BEAT_COST;
      beats_in++;
    end

    // Line rate and stalls
    credit += BEAT_CREDIT;
    if (credit > MAX_CREDIT) begin
      credit = MAX_CREDIT;
    end
    if (stall_left > 0) begin
      stall_left--;
    end else if (stall_percent > 0 && $urandom_range(99) < stall_percent) begin
      stall_left = $urandom_range(stall_length, 1);
    end
    s_tready <= !hold_input && stall_left == 0 && credit >= BEAT_COST && flight.size() < DEPTH;

    // A presented beat stays until it is taken
    if (!(m_tvalid && !m_tready)) begin
      if (flight.size() > 0 && flight[0].due <= cycle && !hold_output) begin
        m_tvalid <= 1'b1;
        m_tdata  <= flight[0].data;
        m_tlast  <= flight[0].last;
      end else begin
        m_tvalid <= 1'b0;
      end
    end
  end

  function automatic bit empty();
    return flight.size() == 0 && !m_tvalid;
  endfunction

endmodule
