// Flop models for the table write check. Every flop keeps its state in a
// plain $dff that takes D at every step. In the copy mapped with KGL_MIXED, a
// flop with an asynchronous reset also has one arrival flag per bit, which
// can rise at any step and then stays high, and the flop shows its reset
// value while the flag is high. The arrival input is left undriven, which
// sat treats as free at every step, unless the check ties it to the twin's.
(* techmap_celltype = "$aldff" *)
module kgl_table_writes_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  parameter ALOAD_POLARITY = 1;
  input CLK, ALOAD;
  input [WIDTH-1:0] AD, D;
  output [WIDTH-1:0] Q;
  (* keep, kgl_state *) wire [WIDTH-1:0] state;

  \$dff #(.WIDTH(WIDTH), .CLK_POLARITY(1'b1)) u_state (.CLK(CLK), .D(D), .Q(state));
`ifdef KGL_MIXED
  (* keep, kgl_arrive *) wire [WIDTH-1:0] arrive;
  (* keep, kgl_arrived *) wire [WIDTH-1:0] arrived;
  (* keep, kgl_reached *) wire [WIDTH-1:0] reached = arrived | arrive;
  (* keep, kgl_value *) wire [WIDTH-1:0] value = (reached & AD) | (~reached & state);

  \$dff #(.WIDTH(WIDTH), .CLK_POLARITY(1'b1)) u_arrived (.CLK(CLK), .D(reached), .Q(arrived));
  assign Q = value;
`else
  assign Q = state;
`endif
endmodule

(* techmap_celltype = "$dff" *)
module kgl_table_writes_dff (
    CLK,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  (* keep, kgl_state *) wire [WIDTH-1:0] state;

  \$dff #(.WIDTH(WIDTH), .CLK_POLARITY(1'b1)) u_state (.CLK(CLK), .D(D), .Q(state));
  assign Q = state;
endmodule
