// Concurrent assertions of the jmd_bitonic_merge formal properties
module merge_sva #(
    parameter int N       = 4,
    parameter int KEEP    = 8,
    parameter int KEY_W   = 5,
    parameter int WIDTH   = 7,
    parameter int LATENCY = 1
) (
    input logic                       i_clk,
    input logic                       i_check,
    input logic [   N-1:0][WIDTH-1:0] i_a,
    input logic [   N-1:0][WIDTH-1:0] i_b,
    input logic [KEEP-1:0][WIDTH-1:0] i_list
);

  logic [2*N-1:0][WIDTH-1:0] inputs;
  logic [2*N-1:0][WIDTH-1:0] sources;

  function automatic logic sorted(input logic [N-1:0][WIDTH-1:0] list);
    sorted = 1'b1;
    for (int i = 0; i + 1 < N; i++) begin
      sorted = sorted && list[i][WIDTH-1-:KEY_W] < list[i+1][WIDTH-1-:KEY_W];
    end
  endfunction

  function automatic logic unique_keys(input logic [2*N-1:0][WIDTH-1:0] records);
    unique_keys = 1'b1;
    for (int i = 0; i < 2 * N; i++) begin
      for (int j = 0; j < i; j++) begin
        unique_keys = unique_keys && records[i][WIDTH-1-:KEY_W] != records[j][WIDTH-1-:KEY_W];
      end
    end
  endfunction

  assign inputs = {i_b, i_a};

  // Input lists
  m_sorted :
  assume property (@(posedge i_clk) sorted(i_a) && sorted(i_b));
  m_unique :
  assume property (@(posedge i_clk) unique_keys(inputs));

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

  // Properties
  for (genvar rank = 0; rank < KEEP; rank++) begin : g_rank
    logic found;

    always_comb begin
      found = 1'b0;
      for (int i = 0; i < 2 * N; i++) begin
        found = found || i_list[rank] == sources[i];
      end
    end

    a_from_inputs :
    assert property (@(posedge i_clk) i_check |-> found);

    if (rank + 1 < KEEP) begin : g_next
      a_sorted :
      assert property (@(posedge i_clk)
          i_check |-> i_list[rank][WIDTH-1-:KEY_W] < i_list[rank+1][WIDTH-1-:KEY_W]);
    end
  end

  for (genvar source = 0; source < 2 * N; source++) begin : g_source
    logic kept;

    always_comb begin
      kept = 1'b0;
      for (int rank = 0; rank < KEEP; rank++) begin
        kept = kept || i_list[rank] == sources[source];
      end
    end

    a_smallest_kept :
    assert property (@(posedge i_clk)
        i_check && sources[source][WIDTH-1-:KEY_W] <= i_list[KEEP-1][WIDTH-1-:KEY_W] |-> kept);
  end

endmodule
