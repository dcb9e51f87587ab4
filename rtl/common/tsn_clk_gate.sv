module tsn_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_o
);

  // the only intended latch in the design, open while clk is low so that the enable cannot
  // change during the high phase and clk_o stays free of glitches
  logic en_latch;

  always_latch begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end

  assign clk_o = clk & en_latch;

endmodule
