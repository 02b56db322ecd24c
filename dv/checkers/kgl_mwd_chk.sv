// Assertions on the history RAM slot schedule
module kgl_mwd_chk
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] read_request,
    input logic [3:0] read_zero,
    input logic [2:0] write_request,
    input logic [3:0][AGE_W-1:0] read_age,
    input logic [2:0][AGE_W-1:0] write_age
);

  // After a relock the phase of the four slots can move, and then a younger
  // instant may meet an older one in a slot. The older one is from before the
  // clear and is never used, so a meeting is legal only within the first
  // instants after a clear.
  localparam int unsigned MEET_AGE = 4;

  logic [3:0] reads;
  logic [AGE_W-1:0] youngest_read_age;
  logic [AGE_W-1:0] youngest_write_age;

  assign reads = read_request & ~read_zero;

  always_comb begin
    youngest_read_age = '0;
    for (int stream = 3; stream >= 0; stream--) begin
      if (reads[stream]) begin
        youngest_read_age = read_age[stream];
      end
    end
    youngest_write_age = '0;
    for (int stream = 2; stream >= 0; stream--) begin
      if (write_request[stream]) begin
        youngest_write_age = write_age[stream];
      end
    end
  end

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot0(
      reads
  ) |-> youngest_read_age < AGE_W'(MEET_AGE));
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot0(
      write_request
  ) |-> youngest_write_age < AGE_W'(MEET_AGE));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({read_request, write_request}));

endmodule
