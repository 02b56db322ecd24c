// Flop models for the table write check. A flop with an asynchronous reset
// holds its value from the first step to the second or takes its reset value
// there, bit by bit and at will. Every other flop holds its value.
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
  wire [WIDTH-1:0] reset;

  \$anyseq #(.WIDTH(WIDTH)) u_reset (.Y(reset));
  \$dff #(.WIDTH(WIDTH), .CLK_POLARITY(1'b1)) u_state (.CLK(CLK), .D((reset & AD) | (~reset & Q)), .Q(Q));
endmodule

(* techmap_celltype = "$adff" *)
module kgl_table_writes_adff (
    CLK,
    ARST,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  parameter ARST_POLARITY = 1;
  parameter ARST_VALUE = 0;
  input CLK, ARST;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  wire [WIDTH-1:0] reset;

  \$anyseq #(.WIDTH(WIDTH)) u_reset (.Y(reset));
  \$dff #(.WIDTH(WIDTH), .CLK_POLARITY(1'b1)) u_state (.CLK(CLK), .D((reset & ARST_VALUE) | (~reset & Q)), .Q(Q));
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

  \$dff #(.WIDTH(WIDTH), .CLK_POLARITY(1'b1)) u_state (.CLK(CLK), .D(Q), .Q(Q));
endmodule
