// Prints -12 by the language rules (Icarus agrees). Verilator 5.052 prints
// 67108852, and -12 once the $bits line is removed.
package repro_pkg;
  typedef struct packed {logic signed [3:0][25:0] energy;} hit_t;
endpackage

module repro_width;
  localparam int unsigned HIT_W = $bits(repro_pkg::hit_t);
  logic [HIT_W-1:0] unused;
endmodule

module repro;
  repro_pkg::hit_t hit;
  repro_width u_width ();
  initial begin
    hit = '0;
    hit.energy[0] = -26'sd12;
    $display("%0d", int'($signed(hit.energy[0])));
    $finish;
  end
endmodule
