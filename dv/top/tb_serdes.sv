// Link serializer model with random ready, bit flips and a word log for the RS checker.
module tb_serdes
  import plt_pkg::*;
  import tb_top_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WordW-1:0] link_data_i,
    input  logic             link_valid_i,
    output logic             link_ready_o
);

  localparam int CodeBytes = (BlockDataWords + BlockParityWords) * 4;
  localparam int MaxByteErrors = RsParityBytes / 2;

  tb_random rng;
  tb_random reset_rng;  // ready in reset, where the chip offers no word
  int file;
  int ready_percent = 100;
  int flip_max;
  int stall_left;
  longint words;
  longint flipped_words;
  longint position;
  bit in_reset = 1'b1;
  logic [WordW-1:0] flip_mask[BlockWords];

  initial begin
    rng = new(2);
    reset_rng = new(6);
    link_ready_o = 1'b0;
  end

  function automatic void open(string name, longint seed);
    rng = new(seed);
    reset_rng = new(seed * 3 + 1);
    file = $fopen({name, ".link"}, "w");
    if (file == 0) $fatal(1, "cannot write %s.link", name);
  endfunction

  function automatic void set_ready(int percent, int byte_errors);
    ready_percent = percent;
    flip_max = byte_errors > MaxByteErrors ? MaxByteErrors : byte_errors;
  endfunction

  function automatic void stall(int cycles);
    stall_left = cycles;
  endfunction

  function automatic void close();
    $fwrite(file, "end %0d\n", words);
    $fclose(file);
  endfunction

  // Up to flip_max distinct code bytes of the block get a random nonzero error, the marker none.
  function automatic void plan_block();
    bit taken[int];
    int errors = rng.range(0, flip_max);
    foreach (flip_mask[i]) flip_mask[i] = '0;
    while (taken.size() < errors) begin
      int index = rng.below(CodeBytes);
      if (taken.exists(index)) continue;
      taken[index] = 1'b1;
      flip_mask[1+index/4][8*(3-index%4)+:8] = 8'(rng.range(1, 255));
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (!in_reset && file != 0) $fwrite(file, "reset\n");
      in_reset = 1'b1;
      position = 0;
      link_ready_o <= reset_rng.below(2) == 1;
    end else begin
      in_reset = 1'b0;
      if (link_valid_i && link_ready_o) begin
        logic [WordW-1:0] flipped;
        if (position % BlockWords == 0) plan_block();
        flipped = link_data_i ^ flip_mask[position%BlockWords];
        flipped_words += flipped != link_data_i;
        $fwrite(file, "%08x %08x\n", link_data_i, flipped);
        words++;
        position++;
      end
      if (stall_left > 0) begin
        stall_left--;
        link_ready_o <= 1'b0;
      end else begin
        link_ready_o <= rng.below(100) < ready_percent;
      end
    end
  end

endmodule
