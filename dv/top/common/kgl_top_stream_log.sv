// Output stream of two runs, kept per block and class for comparison between them
module kgl_top_stream_log #(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] tdata,
    input logic        tvalid,
    input logic        tready,
    input logic        tlast
);

  localparam int RUNS = 2;
  localparam int TYPE_SINGLE = 0;
  localparam int TYPE_PROMPT = 1;
  localparam int TYPE_DELAYED = 2;
  localparam int TYPE_SNAPSHOT = 3;

  int     run = 0;
  bit     recording = 1'b0;
  longint singles         [RUNS][NUM_BLOCKS][$];
  longint prompts         [RUNS][$];
  longint delayed         [RUNS][$];
  int     snapshots       [NUM_BLOCKS];
  longint snapshot_beats  [NUM_BLOCKS];
  longint packet          [$];
  int     excluded_blocks = 0;

  function automatic void start(input int which);
    run = which;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      singles[run][b].delete();
      snapshots[b] = 0;
      snapshot_beats[b] = 0;
    end
    prompts[run].delete();
    delayed[run].delete();
    recording = 1'b1;
  endfunction

  function automatic void stop();
    recording = 1'b0;
  endfunction

  // A coincidence record is kept when both of its blocks are compared
  function automatic void keep(input longint words[$], input int excluded);
    int kind;
    int block_a;
    int block_b;

    kind = int'(words[0][63:60]);
    if (kind == TYPE_PROMPT || kind == TYPE_DELAYED) begin
      block_a = int'(words[0][51:46]);
      block_b = int'(words[0][45:40]);
    end else begin
      block_a = int'(words[0][51:47]);
      block_b = block_a;
    end
    case (kind)
      TYPE_SINGLE: begin
        if (block_a < NUM_BLOCKS) begin
          foreach (words[i]) singles[run][block_a].push_back(words[i]);
        end
      end
      TYPE_PROMPT, TYPE_DELAYED: begin
        if (((excluded >> block_a) & 1) == 0 && ((excluded >> block_b) & 1) == 0) begin
          foreach (words[i]) begin
            if (kind == TYPE_PROMPT) prompts[run].push_back(words[i]);
            else delayed[run].push_back(words[i]);
          end
        end
      end
      TYPE_SNAPSHOT: begin
        if (block_a < NUM_BLOCKS) begin
          snapshots[block_a]++;
          snapshot_beats[block_a] += longint'(words.size());
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      packet.delete();
    end else if (tvalid && tready) begin
      packet.push_back(longint'(tdata));
      if (tlast) begin
        if (recording) begin
          keep(packet, excluded_blocks);
        end
        packet.delete();
      end
    end
  end

  function automatic int compare_words(input string what, input longint first[$],
                                       input longint second[$]);
    int length;

    length = first.size() < second.size() ? first.size() : second.size();
    for (int i = 0; i < length; i++) begin
      if (first[i] != second[i]) begin
        $display("error: %s differ at word %0d: %016h without, %016h with", what, i, first[i],
                 second[i]);
        return 1;
      end
    end
    if (first.size() != second.size()) begin
      $display("error: %s: %0d words without, %0d with", what, first.size(), second.size());
      return 1;
    end
    return 0;
  endfunction

  // Differences between run 0 and run 1, blocks in the mask left out
  function automatic int compare(input int excluded);
    int differences;

    differences = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (((excluded >> b) & 1) == 0) begin
        differences += compare_words($sformatf("block %0d singles", b), singles[0][b],
                                     singles[1][b]);
      end
    end
    differences += compare_words("prompt records", prompts[0], prompts[1]);
    differences += compare_words("delayed records", delayed[0], delayed[1]);
    return differences;
  endfunction

  function automatic int single_count(input int which, input int block);
    return singles[which][block].size() / 2;
  endfunction

  function automatic int prompt_count(input int which);
    return prompts[which].size() / 3;
  endfunction

  function automatic int delayed_count(input int which);
    return delayed[which].size() / 3;
  endfunction

endmodule
