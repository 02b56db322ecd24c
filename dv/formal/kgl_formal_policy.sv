// Pairs that a coincidence policy reports, from the candidates of a stream
module kgl_formal_policy
  import kgl_pkg::*;
#(
    parameter int unsigned POLICY = 0,
    parameter int unsigned ROWS   = 6,
    parameter int unsigned COLS   = 6
) (
    input  logic [ROWS-1:0][COLS-1:0] candidate,
    input  logic [ROWS-1:0][     1:0] row_energy,
    input  logic [COLS-1:0][     1:0] col_energy,
    output logic [ROWS-1:0][COLS-1:0] reported
);

  localparam int unsigned SIDE = (ROWS > COLS) ? ROWS : COLS;

  typedef struct packed {
    logic [1:0]      partners;
    logic [SIDE-1:0] best;
  } choice_t;

  // A single's partners and its highest-energy partner. Partners are
  // numbered in merged order, so the lowest number wins a tie of energy.
  function automatic choice_t choose(input logic [SIDE-1:0] partner,
                                     input logic [SIDE-1:0][1:0] energy);
    choice_t    choice;
    logic [1:0] highest;
    choice  = '0;
    highest = '0;
    for (int other = 0; other < int'(SIDE); other++) begin
      if (partner[other]) begin
        if (choice.partners == 2'd0 || energy[other] > highest) begin
          choice.best        = '0;
          choice.best[other] = 1'b1;
          highest            = energy[other];
        end
        choice.partners = (choice.partners == 2'd0) ? 2'd1 : 2'd2;
      end
    end
    return choice;
  endfunction

  choice_t [ROWS-1:0] row_choice;
  choice_t [COLS-1:0] col_choice;

  always_comb begin
    for (int row = 0; row < int'(ROWS); row++) begin
      logic [SIDE-1:0]      partner;
      logic [SIDE-1:0][1:0] energy;
      partner = '0;
      energy  = '0;
      for (int col = 0; col < int'(COLS); col++) begin
        partner[col] = candidate[row][col];
        energy[col]  = col_energy[col];
      end
      row_choice[row] = choose(partner, energy);
    end
    for (int col = 0; col < int'(COLS); col++) begin
      logic [SIDE-1:0]      partner;
      logic [SIDE-1:0][1:0] energy;
      partner = '0;
      energy  = '0;
      for (int row = 0; row < int'(ROWS); row++) begin
        partner[row] = candidate[row][col];
        energy[row]  = row_energy[row];
      end
      col_choice[col] = choose(partner, energy);
    end
  end

  always_comb begin
    for (int row = 0; row < int'(ROWS); row++) begin
      for (int col = 0; col < int'(COLS); col++) begin
        unique case (kgl_policy_e'(POLICY))
          POLICY_KILL_ALL: begin
            reported[row][col] = candidate[row][col] && (row_choice[row].partners == 2'd1) &&
                (col_choice[col].partners == 2'd1);
          end
          POLICY_HIGHEST: begin
            reported[row][col] = candidate[row][col] && row_choice[row].best[col] &&
                col_choice[col].best[row];
          end
          default: begin
            reported[row][col] = candidate[row][col];
          end
        endcase
      end
    end
  end

endmodule
