// Merger minimum of a few keys

// Two equal keys go to the lower index, so the caller orders its inputs by
// channel. Serial order is total only while every eligible time stamp lies
// within half the time range of the others, which the release rule keeps.
module slk_merger_min
  import slk_pkg::*;
#(
    parameter int unsigned N = 4,
    parameter int unsigned TIME_WIDTH = TIME_W,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0]                 eligible,
    input  logic [      N-1:0][TIME_WIDTH-1:0] ts,
    input  logic [      N-1:0][    FRAC_W-1:0] frac,
    output logic                               found,
    output logic [INDEX_W-1:0]                 index
);

  logic [N-1:0][N-1:0] first;
  logic [N-1:0]        win;

  // Serial order of two time stamps
  function automatic logic precedes(input logic [TIME_WIDTH-1:0] a, input logic [TIME_WIDTH-1:0] b);
    logic [TIME_WIDTH-1:0] difference;
    difference = a - b;
    return difference[TIME_WIDTH-1];
  endfunction

  // Compare every pair once
  always_comb begin
    first = '0;
    for (int low = 0; low < N; low++) begin
      for (int high = low + 1; high < N; high++) begin
        if (ts[low] == ts[high]) begin
          first[low][high] = frac[low] <= frac[high];
        end else begin
          first[low][high] = precedes(ts[low], ts[high]);
        end
      end
    end
  end

  // Keep the key no other eligible key precedes
  always_comb begin
    for (int candidate = 0; candidate < N; candidate++) begin
      win[candidate] = eligible[candidate];
      for (int other = 0; other < N; other++) begin
        if (other < candidate) begin
          win[candidate] &= !eligible[other] || !first[other][candidate];
        end else if (other > candidate) begin
          win[candidate] &= !eligible[other] || first[candidate][other];
        end
      end
    end
  end

  // Encode the one-hot winner
  always_comb begin
    found = |win;
    index = '0;
    for (int candidate = 0; candidate < N; candidate++) begin
      if (win[candidate]) begin
        index |= INDEX_W'(candidate);
      end
    end
  end

endmodule
