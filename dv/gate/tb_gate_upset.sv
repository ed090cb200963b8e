// Single-event upset in one copy of a configuration bit of the synthesized netlist.
`include "gate_copies.svh"

module tb_gate_upset;

  // The upset forces the D pin of the copy 1 flop, not its net, for one clock edge. The net also
  // feeds the other copies in the netlist, and a real upset hits the stored state of one flop.
  // Copy 1 is kept inverted, so healthy copies have QN1 equal to the inverse of QN0 and QN2.
  logic clk;
  logic stored;
  longint edges;
  longint upset_edge;
  int errors;

  assign clk = tb_top.clk;

  always @(posedge clk) edges <= edges + 1;

  function automatic bit healthy();
    return (`GATE_COPY1 .QN == !`GATE_COPY0 .QN) && (`GATE_COPY0 .QN == `GATE_COPY2 .QN);
  endfunction

  task automatic check(bit expected, string when);
    if (healthy() != expected) begin
      errors++;
      $display("ERROR gate upset: copies of configuration bit %0d %s %s", `GATE_UPSET_BIT,
               expected ? "disagree" : "agree", when);
    end
  endtask

  initial begin
    edges = 0;
    errors = 0;
    if ($value$plusargs("gate_upset=%d", upset_edge)) begin
      while (edges < upset_edge - 1) @(negedge clk);
      check(1'b1, "before the upset");

      stored = `GATE_COPY1 .D;
      force `GATE_COPY1 .D = !stored;
      @(posedge clk);
      @(negedge clk);
      release `GATE_COPY1 .D;
      check(1'b0, "in the cycle after the upset");
      $display("  gate upset: copy 1 of configuration bit %0d flipped at clock edge %0d",
               `GATE_UPSET_BIT, upset_edge);

      @(negedge clk);
      check(1'b1, "one cycle after the upset");
      if (errors != 0) $fatal(1, "FAIL gate upset: %0d errors", errors);
    end
  end

endmodule

bind tb_top tb_gate_upset u_gate_upset ();
