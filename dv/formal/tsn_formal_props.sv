// The proof reads these two alone and everything else with its concurrent assertions ignored, so
// that a harness can reach into the unit it checks and still carry immediate properties.
module tsn_formal_assert (
    input logic en,
    input logic ok
);

  always_comb begin
    if (en) begin
      assert (ok);
    end
  end

endmodule

module tsn_formal_assume (
    input logic en,
    input logic ok
);

  always_comb begin
    if (en) begin
      assume (ok);
    end
  end

endmodule
