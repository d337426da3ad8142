// Formal harness of jmd_bitonic_merge
module merge_props #(
    parameter int N              = 4,
    parameter int KEEP           = 8,
    parameter int KEY_W          = 5,
    parameter int WIDTH          = 7,
    parameter int LAYER_BASE     = 0,
    parameter int LAYERS_PER_REG = 3,
    parameter bit REG_LAST       = 1'b1
) (
    input logic                    i_clk,
    input logic [N-1:0][WIDTH-1:0] i_a,
    input logic [N-1:0][WIDTH-1:0] i_b
);

  localparam int LAYERS = 1 + $clog2(N);

  function automatic int register_count();
    register_count = 0;
    for (int l = 0; l < LAYERS; l++) begin
      if ((LAYER_BASE + l + 1) % LAYERS_PER_REG == 0 || (REG_LAST && l == LAYERS - 1)) begin
        register_count++;
      end
    end
  endfunction

  localparam int LATENCY = register_count();
  localparam int FILL_W = $clog2(LATENCY + 2);

  logic [FILL_W-1:0]            filled_r = '0;
  logic [  KEEP-1:0][WIDTH-1:0] list;
  logic [   2*N-1:0][WIDTH-1:0] inputs;
  logic [   2*N-1:0][WIDTH-1:0] sources;

  jmd_bitonic_merge #(
      .N             (N),
      .KEEP          (KEEP),
      .WIDTH         (WIDTH),
      .KEY_W         (KEY_W),
      .LAYER_BASE    (LAYER_BASE),
      .LAYERS_PER_REG(LAYERS_PER_REG),
      .REG_LAST      (REG_LAST)
  ) u_merge (
      .i_clk (i_clk),
      .i_a   (i_a),
      .i_b   (i_b),
      .o_list(list)
  );

  function automatic logic [KEY_W-1:0] key(input logic [WIDTH-1:0] record);
    return record[WIDTH-1-:KEY_W];
  endfunction

  // Input lists
  // Both lists ascend and every key is unique, as in jmd_bmrg.
  assign inputs = {i_b, i_a};

  always_comb begin
    for (int i = 0; i + 1 < N; i++) begin
      assume (key(i_a[i]) < key(i_a[i+1]) && key(i_b[i]) < key(i_b[i+1]));
    end
    for (int i = 0; i < 2 * N; i++) begin
      for (int j = 0; j < i; j++) begin
        assume (key(inputs[i]) != key(inputs[j]));
      end
    end
  end

  // Inputs aligned with the output
  if (LATENCY == 0) begin : g_comb
    assign sources = inputs;
  end else begin : g_delay
    logic [2*N-1:0][WIDTH-1:0] pipe_r[LATENCY];

    always_ff @(posedge i_clk) begin
      pipe_r[0] <= inputs;
      for (int stage = 1; stage < LATENCY; stage++) begin
        pipe_r[stage] <= pipe_r[stage-1];
      end
    end

    assign sources = pipe_r[LATENCY-1];
  end

  always_ff @(posedge i_clk) begin
    if (int'(filled_r) < LATENCY) begin
      filled_r <= filled_r + 1'b1;
    end
  end

  // Properties
  for (genvar rank = 0; rank < KEEP; rank++) begin : g_rank
    logic found;

    always_comb begin
      found = 1'b0;
      for (int i = 0; i < 2 * N; i++) begin
        found = found || list[rank] == sources[i];
      end
    end

    always_comb begin
      if (int'(filled_r) == LATENCY) begin
        p_from_inputs : assert (found);
        if (rank + 1 < KEEP) begin
          p_sorted : assert (key(list[rank]) < key(list[rank+1]));
        end
      end
    end
  end

  for (genvar source = 0; source < 2 * N; source++) begin : g_source
    logic kept;

    always_comb begin
      kept = 1'b0;
      for (int rank = 0; rank < KEEP; rank++) begin
        kept = kept || list[rank] == sources[source];
      end
    end

    always_comb begin
      if (int'(filled_r) == LATENCY) begin
        p_smallest_kept : assert (key(sources[source]) > key(list[KEEP-1]) || kept);
      end
    end
  end

endmodule
