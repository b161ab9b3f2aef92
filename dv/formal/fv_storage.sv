// Storage words for proof lemmas

module fv_storage #(
    parameter int unsigned WORDS = 4,
    parameter int unsigned WIDTH = 4
) (
    input logic [WIDTH-1:0] storage[WORDS]
);

  // Hold the words in a vector, which a harness can read by hierarchical name
  logic [WORDS-1:0][WIDTH-1:0] words;

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    assign words[word] = storage[word];
  end

endmodule
