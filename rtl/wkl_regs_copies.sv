// Per-master fail-entry copies and history indexes of the register file
//
// Each master keeps the PATTERN of the entry that its FAIL_ENTRY_LO read saw, so that its
// FAIL_ENTRY_HI read returns the same entry and pops only when nothing has popped since.
// Each master also has its own HIST_INDEX, and every history read carries its master so
// that the data lands in that master's register. The in-system build has one master.

module wkl_regs_copies
  import wkl_pkg::*;
#(
    parameter bit HYBRID = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  master_e                         regs_copies_master,
    input  logic                            regs_copies_lo_read,
    input  logic                            regs_copies_hi_read,
    input  logic                            regs_copies_hist_write,
    input  logic     [HIST_INDEX_WIDTH-1:0] regs_copies_write_data,
    input  logic     [HIST_INDEX_WIDTH-1:0] regs_copies_write_mask,
    input  logic                            regs_copies_fifo_not_empty,
    input  pattern_t                        regs_copies_head_pattern,
    input  logic                            regs_copies_fifo_clear,
    output logic                            regs_cmp_fifo_pop,
    output logic     [  REG_DATA_WIDTH-1:0] copies_regs_hi_word,
    output logic                            regs_seq_hist_read,
    output logic     [HIST_INDEX_WIDTH-1:0] regs_seq_hist_index,
    output master_e                         regs_seq_hist_master,
    output logic     [HIST_INDEX_WIDTH-1:0] copies_regs_hist_index
);

  localparam int unsigned NumMasters = HYBRID ? 2 : 1;

  // Fail entry copies
  // The FIFO clear in SEED counts as a pop, also in the cycle of a LO read, since the
  // entry that the read copied is gone at the end of it.
  pattern_t [NumMasters-1:0] copy_pattern_q;
  logic [NumMasters-1:0] copy_valid_q;
  logic [NumMasters-1:0] copy_stale_q;
  logic [NumMasters-1:0] hi_pop;
  logic served_copy_valid;
  logic served_copy_stale;
  pattern_t served_copy_pattern;
  logic served_hi_pop;

  for (genvar master = 0; master < NumMasters; master++) begin : g_entry_copy
    logic served;
    logic lo_read;
    logic hi_read;

    assign served  = (regs_copies_master == master_e'(master));
    assign lo_read = regs_copies_lo_read && served;
    assign hi_read = regs_copies_hi_read && served;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_valid_q[master] <= 1'b0;
      end else if (lo_read || hi_read) begin
        copy_valid_q[master] <= lo_read && regs_copies_fifo_not_empty;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_pattern_q[master] <= '0;
      end else if (lo_read && regs_copies_fifo_not_empty) begin
        copy_pattern_q[master] <= regs_copies_head_pattern;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_stale_q[master] <= 1'b0;
      end else if (lo_read || regs_cmp_fifo_pop || regs_copies_fifo_clear) begin
        copy_stale_q[master] <= !lo_read || regs_copies_fifo_clear;
      end
    end

    assign hi_pop[master] = copy_valid_q[master] ? !copy_stale_q[master] :
        regs_copies_fifo_not_empty;
  end

  if (HYBRID) begin : g_copy_two
    assign served_copy_valid   = copy_valid_q[regs_copies_master];
    assign served_copy_stale   = copy_stale_q[regs_copies_master];
    assign served_copy_pattern = copy_pattern_q[regs_copies_master];
    assign served_hi_pop       = hi_pop[regs_copies_master];
  end else begin : g_copy_one
    assign served_copy_valid   = copy_valid_q[MASTER_APB];
    assign served_copy_stale   = copy_stale_q[MASTER_APB];
    assign served_copy_pattern = copy_pattern_q[MASTER_APB];
    assign served_hi_pop       = hi_pop[MASTER_APB];
  end

  assign regs_cmp_fifo_pop = regs_copies_hi_read && served_hi_pop && regs_copies_fifo_not_empty;

  // HI word, from the copy when there is one and from the head otherwise
  always_comb begin
    if (served_copy_valid) begin
      copies_regs_hi_word = {!served_copy_stale, 15'd0, served_copy_pattern};
    end else if (regs_copies_fifo_not_empty) begin
      copies_regs_hi_word = {1'b1, 15'd0, regs_copies_head_pattern};
    end else begin
      copies_regs_hi_word = '0;
    end
  end

  // History indexes
  // The RAM has one read port, and the register file serves one access per cycle, so the
  // reads of the two masters never meet.
  logic [NumMasters-1:0][HIST_INDEX_WIDTH-1:0] hist_index_q;
  logic [NumMasters-1:0] hist_index_write;
  logic [NumMasters-1:0][HIST_INDEX_WIDTH-1:0] hist_index_merged;

  for (genvar master = 0; master < NumMasters; master++) begin : g_hist_index
    assign hist_index_write[master] = regs_copies_hist_write &&
        (regs_copies_master == master_e'(master));
    assign hist_index_merged[master] = (hist_index_q[master] & ~regs_copies_write_mask) |
        (regs_copies_write_data & regs_copies_write_mask);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hist_index_q[master] <= '0;
      end else if (hist_index_write[master]) begin
        hist_index_q[master] <= hist_index_merged[master];
      end
    end
  end

  assign regs_seq_hist_read   = regs_copies_hist_write;
  assign regs_seq_hist_master = regs_copies_master;

  if (HYBRID) begin : g_hist_two
    assign regs_seq_hist_index    = hist_index_merged[regs_copies_master];
    assign copies_regs_hist_index = hist_index_q[regs_copies_master];
  end else begin : g_hist_one
    assign regs_seq_hist_index    = hist_index_merged[MASTER_APB];
    assign copies_regs_hist_index = hist_index_q[MASTER_APB];
  end

endmodule
