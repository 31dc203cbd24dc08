// Masked XOR space compactor for one partition
//
// Scan-out and its tag are registered at the end of the tag cycle T and held until the
// next tag, which comes at least four cycles later. In T+2 the X-control mask for that
// shift cycle clears the masked chains, and every output bit takes the parity of the
// chains whose weight-3 column sets it. The word and its tag are valid for one cycle in
// T+3.

module wkl_compactor
  import wkl_pkg::*;
  import wkl_tables_pkg::COMPACTOR_CLUSTER_COLUMN;
  import wkl_tables_pkg::COMPACTOR_SHARED_COLUMN;
#(
    parameter bit SHARED = 1'b0,
    parameter int unsigned CHAINS = CLUSTER_CHAINS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  tag_t                  seq_resp_tag,
    input  logic     [CHAINS-1:0] part_scan_out,
    input  logic     [CHAINS-1:0] xctl_mask,
    output compact_t              compactor_word,
    output tag_t                  compactor_tag
);

  localparam int unsigned Stages = 3;

  logic [CHAINS-1:0] scan_out_q;
  tag_t tag_q;
  logic [Stages-1:0] valid_q;
  logic [CHAINS-1:0] unmasked;
  compact_t word;
  compact_t word_q;

  compact_t columns[CHAINS];

  // Column table of the partition class
  if (SHARED) begin : g_shared_columns
    if (CHAINS != SHARED_CHAINS) begin : g_width_check
      $error("wkl_compactor: the shared partition has %0d chains", SHARED_CHAINS);
    end
    for (genvar chain = 0; chain < CHAINS; chain++) begin : g_column
      assign columns[chain] = COMPACTOR_SHARED_COLUMN[chain];
    end
  end else begin : g_cluster_columns
    if (CHAINS != CLUSTER_CHAINS) begin : g_width_check
      $error("wkl_compactor: a cluster partition has %0d chains", CLUSTER_CHAINS);
    end
    for (genvar chain = 0; chain < CHAINS; chain++) begin : g_column
      assign columns[chain] = COMPACTOR_CLUSTER_COLUMN[chain];
    end
  end

  // Capture in T
  // The scan-out and word registers have no reset. Each is written before the
  // valid bit that reads it is set.
  always_ff @(posedge clk) begin
    if (seq_resp_tag.valid) begin
      scan_out_q <= part_scan_out;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (seq_resp_tag.valid) begin
      tag_q <= seq_resp_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], seq_resp_tag.valid};
    end
  end

  // Mask and compact in T+2
  assign unmasked = scan_out_q & ~xctl_mask;

  always_comb begin
    word = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      word ^= columns[chain] & {COMPACT_WIDTH{unmasked[chain]}};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      word_q <= word;
    end
  end

  // Output in T+3
  assign compactor_word = word_q;

  always_comb begin
    compactor_tag = tag_q;
    compactor_tag.valid = valid_q[Stages-1];
  end

endmodule
