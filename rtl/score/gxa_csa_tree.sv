// Carry-save reduction of a word array by a fixed number of 3:2 levels.
module gxa_csa_tree #(
    parameter int unsigned Inputs  = 129,
    parameter int unsigned Width   = 33,
    parameter int unsigned Levels  = 6,
    parameter int unsigned Outputs = 12
) (
    input  logic [Width-1:0] in_words [ Inputs],
    output logic [Width-1:0] out_words[Outputs]
);

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count = Inputs;
    for (int unsigned step = 0; step < level; step++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int unsigned level_offset(int unsigned level);
    int unsigned offset = 0;
    for (int unsigned step = 0; step < level; step++) offset += level_count(step);
    return offset;
  endfunction

  localparam int unsigned TotalWords = level_offset(Levels + 1);

  if (level_count(Levels) != Outputs) begin : g_bad_outputs
    $error("gxa_csa_tree: Outputs does not match Inputs and Levels");
  end

  // Every level sits in one flat array, so no generate scope reaches into another.
  logic [Width-1:0] words[TotalWords];

  for (genvar index = 0; index < Inputs; index++) begin : g_in
    assign words[index] = in_words[index];
  end

  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned InBase = level_offset(level - 1);
    localparam int unsigned OutBase = level_offset(level);
    localparam int unsigned Groups = level_count(level - 1) / 3;
    localparam int unsigned Rest = level_count(level - 1) % 3;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [Width-1:0] x, y, z;
      assign x = words[InBase+3*group];
      assign y = words[InBase+3*group+1];
      assign z = words[InBase+3*group+2];
      assign words[OutBase+2*group] = x ^ y ^ z;
      assign words[OutBase+2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar index = 0; index < Rest; index++) begin : g_pass
      assign words[OutBase+2*Groups+index] = words[InBase+3*Groups+index];
    end
  end

  for (genvar index = 0; index < Outputs; index++) begin : g_out
    assign out_words[index] = words[level_offset(Levels)+index];
  end

endmodule
