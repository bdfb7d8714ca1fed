// Decoder core table fetch
module rb_ldpc_core_fetch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fe_start_i,
    input  wire        fe_flush_i,
    input  wire [ 5:0] fe_passes_i,
    input  wire [ 2:0] fe_prof_i,
    input  wire [ 6:0] fe_z_i,
    input  wire [ 5:0] fe_nb_i,
    input  wire [ 4:0] fe_mb_i,
    output wire        tbl_req_o,
    output wire [10:0] tbl_addr_o,
    input  wire        tbl_gnt_i,
    input  wire [11:0] tbl_data_i,
    output wire        fe_valid_o,
    output wire [ 4:0] fe_col_o,
    output wire [ 5:0] fe_shift_o,
    output wire        fe_last_o,
    output wire        fe_err_o,
    input  wire        fe_pop_i
);

  `include "rb_ldpc_defs.vh"

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam ITEM_W = LDPC_COL_W + LDPC_SHIFT_W + 2;
  localparam [COUNT_W-1:0] LAST_FREE = DEPTH - 1;
  localparam [31:0] LAST_ENTRY_INDEX = LDPC_ENTRIES - 1;
  localparam [LDPC_ENTRY_W-1:0] LAST_ENTRY = LAST_ENTRY_INDEX[LDPC_ENTRY_W-1:0];

  // request
  reg req_q;
  reg [LDPC_ENTRY_W-1:0] addr_q;
  reg [LDPC_PROF_W-1:0] prof_q;
  reg stale_q;
  reg [LDPC_ENTRY_W:0] next_q;
  reg more_q;

  // answer and pass count
  reg arrive_q;
  reg [LDPC_ENTRY_W-1:0] arrive_entry_q;
  reg [LDPC_MB_W-1:0] lasts_q;
  reg [LDPC_ITER_W-1:0] pass_q;

  // prefetch queue
  reg [ITEM_W-1:0] item_q[0:DEPTH-1];
  reg [PTR_W-1:0] write_q;
  reg [PTR_W-1:0] read_q;
  reg [COUNT_W-1:0] count_q;

  wire grant = req_q && tbl_gnt_i;

  // check the arriving entry
  wire [LDPC_COL_W-1:0] entry_col = tbl_data_i[LDPC_TE_COL_LSB+:LDPC_COL_W];
  wire [LDPC_SHIFT_W-1:0] entry_shift = tbl_data_i[LDPC_TE_SHIFT_LSB+:LDPC_SHIFT_W];
  wire entry_last = tbl_data_i[LDPC_TE_LAST];
  wire pass_end = arrive_q && entry_last && (lasts_q + 1'b1 == fe_mb_i);
  wire final_pass = pass_q + 1'b1 == fe_passes_i;
  wire entry_bad_col = {1'b0, entry_col} >= fe_nb_i;
  wire entry_bad_shift = {1'b0, entry_shift} >= fe_z_i;
  wire entry_unended = (arrive_entry_q == LAST_ENTRY) && !pass_end;
  wire entry_err = entry_bad_col || entry_bad_shift || entry_unended;
  wire push = arrive_q && !fe_flush_i;
  wire pop = fe_pop_i && (count_q != 0);

  // Ask for the next entry only while the queue can take everything already asked for.
  wire [COUNT_W-1:0] committed = count_q + {2'd0, arrive_q} + {2'd0, req_q};
  wire                    launch = more_q && !next_q[LDPC_ENTRY_W] && (!req_q || grant) &&
      (committed <= LAST_FREE) && !pass_end && !fe_flush_i && !fe_start_i &&
      !(push && entry_err);

  // Hold a request, with its profile, until granted. A stale request can outlive its
  // codeword, and the next one may name another profile.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= 1'b0;
      addr_q  <= {LDPC_ENTRY_W{1'b0}};
      prof_q  <= {LDPC_PROF_W{1'b0}};
      stale_q <= 1'b0;
    end else begin
      if (launch) begin
        req_q   <= 1'b1;
        addr_q  <= next_q[LDPC_ENTRY_W-1:0];
        prof_q  <= fe_prof_i;
        stale_q <= 1'b0;
      end else if (grant) begin
        req_q <= 1'b0;
      end else if (req_q && (pass_end || fe_flush_i)) begin
        stale_q <= 1'b1;
      end
    end
  end

  // walk the entries, pass after pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q  <= {(LDPC_ENTRY_W + 1) {1'b0}};
      more_q  <= 1'b0;
      lasts_q <= {LDPC_MB_W{1'b0}};
      pass_q  <= {LDPC_ITER_W{1'b0}};
    end else if (fe_flush_i) begin
      more_q <= 1'b0;
    end else if (fe_start_i) begin
      next_q  <= {(LDPC_ENTRY_W + 1) {1'b0}};
      more_q  <= 1'b1;
      lasts_q <= {LDPC_MB_W{1'b0}};
      pass_q  <= {LDPC_ITER_W{1'b0}};
    end else begin
      if (launch) begin
        next_q <= next_q + 1'b1;
      end
      if (pass_end) begin
        next_q  <= {(LDPC_ENTRY_W + 1) {1'b0}};
        more_q  <= !final_pass;
        lasts_q <= {LDPC_MB_W{1'b0}};
        pass_q  <= pass_q + 1'b1;
      end else if (push && entry_err) begin
        more_q <= 1'b0;
      end else if (arrive_q && entry_last) begin
        lasts_q <= lasts_q + 1'b1;
      end
    end
  end

  // Data arrives the clock after the grant. Entries past the pass end and those of a request
  // made before a flush are dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q       <= 1'b0;
      arrive_entry_q <= {LDPC_ENTRY_W{1'b0}};
    end else begin
      arrive_q       <= grant && !stale_q && !pass_end && !fe_flush_i && more_q;
      arrive_entry_q <= addr_q;
    end
  end

  // queue pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {PTR_W{1'b0}};
      read_q  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (fe_flush_i) begin
      write_q <= {PTR_W{1'b0}};
      read_q  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      item_q[write_q] <= {entry_err, entry_last, entry_shift, entry_col};
    end
  end

  wire [ITEM_W-1:0] head = item_q[read_q];

  assign tbl_req_o  = req_q;
  assign tbl_addr_o = {prof_q, addr_q};
  assign fe_valid_o = count_q != 0;
  assign fe_col_o   = head[0+:LDPC_COL_W];
  assign fe_shift_o = head[LDPC_COL_W+:LDPC_SHIFT_W];
  assign fe_last_o  = head[LDPC_COL_W+LDPC_SHIFT_W];
  assign fe_err_o   = head[LDPC_COL_W+LDPC_SHIFT_W+1];

endmodule
