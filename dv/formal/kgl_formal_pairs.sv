// Records of a coincidence window against the pairs a reference owes
module kgl_formal_pairs #(
    parameter  int unsigned SINGLES = 4,
    parameter  int unsigned KEY_W   = 3,
    localparam int unsigned SEQ_W   = $clog2(SINGLES + 1),
    localparam int unsigned COUNT_W = $clog2(SINGLES * SINGLES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Record leaving the window, by the numbers of its singles A and B, and
    // its place in the order of records
    input logic             sent,
    input logic             record_known,
    input logic             record_fields,
    input logic [SEQ_W-1:0] record_a,
    input logic [SEQ_W-1:0] record_b,
    input logic [KEY_W-1:0] record_later,
    input logic [KEY_W-1:0] record_earlier,

    // Pairs the policy reports, and candidates that are killed otherwise
    input logic [SINGLES-1:0][SINGLES-1:0] owed,
    input logic [SINGLES-1:0][SINGLES-1:0] counted,

    input logic killed,
    input logic overflow,
    input logic idle,
    input logic accepted
);

  logic [SINGLES-1:0][SINGLES-1:0] reported_q;
  logic                            sent_seen_q;
  logic [  KEY_W-1:0]              last_later_q;
  logic [  KEY_W-1:0]              last_earlier_q;
  logic [COUNT_W-1:0]              killed_q;
  logic                            accepted_q;
  logic [COUNT_W-1:0]              killed_expected;
  logic                            drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q     <= '0;
      sent_seen_q    <= 1'b0;
      last_later_q   <= '0;
      last_earlier_q <= '0;
      killed_q       <= '0;
      accepted_q     <= 1'b0;
    end else begin
      if (sent && record_known) begin
        reported_q[record_a][record_b] <= 1'b1;
      end
      if (sent) begin
        sent_seen_q    <= 1'b1;
        last_later_q   <= record_later;
        last_earlier_q <= record_earlier;
      end
      killed_q   <= killed_q + COUNT_W'(killed);
      accepted_q <= accepted;
    end
  end

  always_comb begin
    killed_expected = '0;
    for (int a = 0; a < int'(SINGLES); a++) begin
      for (int b = 0; b < int'(SINGLES); b++) begin
        if (counted[a][b] && !owed[a][b]) begin
          killed_expected = killed_expected + 1'b1;
        end
      end
    end
  end

  // A single taken in the cycle before idle was seen is still in the skid
  assign drained = idle && !accepted_q;

  // Every record is a pair of taken singles that the policy reports, with
  // their fields and time difference
  a_record_pair :
  assert property (@(posedge clk) !rst_n || !sent || (record_known && record_fields));

  a_record_policy :
  assert property (@(posedge clk) !rst_n || !sent || owed[record_a][record_b]);

  // Never a pair twice, and records in the stated order
  a_pair_once :
  assert property (@(posedge clk) !rst_n || !sent || !reported_q[record_a][record_b]);

  a_record_order :
  assert property (@(posedge clk) !rst_n || !sent || !sent_seen_q ||
      (record_later > last_later_q) ||
      ((record_later == last_later_q) && (record_earlier > last_earlier_q)));

  // A pair reported early would lose its place once a later single changes
  // the partners, so every reported pair must stay owed
  a_reported_kept :
  assert property (@(posedge clk) !rst_n || ((reported_q & ~owed) == '0));

  // Once the window is idle, every owed pair has been sent and every other
  // candidate has been killed once
  a_complete :
  assert property (@(posedge clk) !rst_n || !drained || (reported_q == owed));

  a_killed_count :
  assert property (@(posedge clk) !rst_n || !drained || (killed_q == killed_expected));

  a_no_overflow :
  assert property (@(posedge clk) !rst_n || !overflow);

endmodule
