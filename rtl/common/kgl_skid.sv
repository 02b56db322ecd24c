// Two-entry skid buffer with registered in_ready.
// The output register streams one word per cycle. A word that arrives while
// the output is held parks in the skid register, and in_ready drops for as
// long as the skid register is occupied. in_ready is low in reset and in the
// first cycle after it.
module kgl_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             in_ready_q;
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;

  logic             push;
  logic             pop;
  logic             out_free;
  logic             out_load;
  logic             skid_load;
  logic             skid_valid_next;
  logic             out_valid_next;

  assign push = in_valid && in_ready_q;
  assign pop = out_valid_q && out_ready;
  assign out_free = !out_valid_q || out_ready;

  // Next occupancy
  assign out_load = out_free && (skid_valid_q || push);
  assign skid_load = push && !out_free;
  assign skid_valid_next = skid_load || (skid_valid_q && !out_free);
  assign out_valid_next = out_load || (out_valid_q && !pop);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      in_ready_q   <= !skid_valid_next;
      out_valid_q  <= out_valid_next;
      skid_valid_q <= skid_valid_next;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
