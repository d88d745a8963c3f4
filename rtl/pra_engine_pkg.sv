// Token and record types private to the detection engine.
package pra_engine_pkg;

  import pra_pkg::*;

  localparam int unsigned AttemptW = 5;  // up to two extra attempts per depth

  // A vector between stages
  typedef struct packed {
    pra_vec_t            vec;
    logic [LayerW-1:0]   depth;     // next depth to extend
    logic [MetricW-1:0]  radius;
    logic [MetricW-1:0]  seg_step;
    logic [MetricW-1:0]  radius0;   // original radius
    logic [KW-1:0]       k;
    logic [SegW-1:0]     segments;
    logic                nearest;
    logic                bank;      // previous stage bank holding its paths
    logic [AttemptW-1:0] attempts;  // retries and fallbacks so far
  } pra_token_t;

  // Latency bound parameters that travel with an LLR record
  typedef struct packed {
    logic [KW-1:0]       k;
    logic [SegW-1:0]     segments;
    logic [LayerW-1:0]   n_layers;
    logic [AttemptW-1:0] attempts;
  } pra_rob_info_t;

  // LATENCY BOUND
  // One attempt at one depth: 576 cycles per survivor in a PS block.
  function automatic int unsigned attempt_bound(int unsigned k, int unsigned segments);
    return 576 * ((k + 7) / 8) + k + segments + 128;
  endfunction

  function automatic int unsigned llr_bound(int unsigned k);
    return k + 64;
  endfunction

  function automatic int unsigned vector_bound(int unsigned k, int unsigned segments,
                                               int unsigned n_layers, int unsigned attempts);
    return (n_layers + attempts) * attempt_bound(k, segments) + llr_bound(k);
  endfunction

  // Waiting behind every vector that can share the engine
  function automatic int unsigned wait_bound(int unsigned rob_depth, int unsigned max_k,
                                             int unsigned max_segments, int unsigned max_layers);
    return (rob_depth + 16) * vector_bound(max_k, max_segments, max_layers, 2 * max_layers);
  endfunction

  // EVENT BACKLOG
  // Each stage raises at most one retry or fallback a cycle, and two events
  // of one vector are at least gap cycles apart, so over n cycles at most
  // min(stages * n, vectors * (n + gap - 1) / gap) events arrive while n - 1
  // leave. The backlog is the largest difference, which is reached within
  // stages * gap cycles when vectors is below gap.
  function automatic int unsigned event_backlog(int unsigned stages, int unsigned vectors,
                                                int unsigned gap);
    int unsigned most;
    int unsigned by_rate;
    int unsigned by_vectors;
    int unsigned arrivals;
    most = 0;
    for (int unsigned n = 1; n <= stages * gap; n++) begin
      by_rate = stages * n;
      by_vectors = vectors * (n + gap - 1) / gap;
      arrivals = (by_rate < by_vectors) ? by_rate : by_vectors;
      if (arrivals + 1 > n + most) begin
        most = arrivals + 1 - n;
      end
    end
    return most;
  endfunction

endpackage
