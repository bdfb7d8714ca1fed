// LDPC code table and profiles
module rb_ldpc_table #(
    parameter CORES       = 2,
    parameter QUEUE_DEPTH = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    // register access
    input  wire                acc_req_i,
    input  wire                acc_write_i,
    input  wire [        13:2] acc_addr_i,
    input  wire [        31:0] acc_wdata_i,
    output wire                acc_done_o,
    output wire [        31:0] acc_rdata_o,
    output wire                acc_err_o,
    // profiles
    output wire [         7:0] prof_enable_o,
    output wire [    8*30-1:0] prof_params_o,
    output wire [     8*8-1:0] prof_last_beat_o,
    output wire [    8*11-1:0] prof_k_o,
    output wire [         7:0] prof_busy_o,
    // packets entering and leaving
    input  wire                hdr_accept_i,
    input  wire [         2:0] hdr_prof_i,
    input  wire                st_depart_i,
    input  wire [         2:0] st_prof_i,
    // table copies
    input  wire [   CORES-1:0] tbl_req_i,
    input  wire [CORES*11-1:0] tbl_addr_i,
    output wire [   CORES-1:0] tbl_gnt_o,
    output wire [CORES*12-1:0] tbl_data_o
);

  `include "rb_ldpc_defs.vh"
  `include "rb_ldpc_regs.vh"

  // A profile holds at most the packet that is loading, every packet in the order queue and four
  // status beats in the output buffer.
  localparam BUSY_W = $clog2(QUEUE_DEPTH + 6);
  localparam COPY_DEPTH = LDPC_PROFILES * LDPC_ENTRIES;

  // access decode
  wire is_table = acc_addr_i[13];
  wire [LDPC_PROF_W-1:0] prof = is_table ? acc_addr_i[12:10] : acc_addr_i[6:4];
  wire [LDPC_ENTRY_W-1:0] entry = acc_addr_i[9:2];
  wire [1:0] field = acc_addr_i[3:2];
  wire is_cfg = !is_table && field == LDPC_REG_PROF_CFG[3:2];
  wire is_dec = !is_table && field == LDPC_REG_PROF_DEC[3:2];
  wire is_ctrl = !is_table && field == LDPC_REG_PROF_CTRL[3:2];

  // write legality
  wire [LDPC_Z_W-1:0] new_z = acc_wdata_i[LDPC_CFG_Z_LSB+:LDPC_Z_W];
  wire [LDPC_NB_W-1:0] new_nb = acc_wdata_i[LDPC_CFG_NB_LSB+:LDPC_NB_W];
  wire [LDPC_MB_W-1:0] new_mb = acc_wdata_i[LDPC_CFG_MB_LSB+:LDPC_MB_W];
  wire [LDPC_ITER_W-1:0] new_iter = acc_wdata_i[LDPC_DEC_ITER_LSB+:LDPC_ITER_W];
  wire                      cfg_legal = new_z >= LDPC_ZMIN && new_z <= LDPC_ZMAX && new_nb <= LDPC_NB_MAX &&
      new_mb >= LDPC_MB_MIN && new_mb <= LDPC_MB_MAX && {1'b0, new_mb} < new_nb;
  wire dec_legal = new_iter >= 1 && new_iter <= LDPC_ITER_MAX;

  // Packet length in beats and k are formed when PROF_CFG is written, so that a header only
  // selects them.
  localparam N_W = 12;
  localparam [31:0] RESET_Z = {25'd0, LDPC_RESET_Z};
  localparam [31:0] RESET_NB = {26'd0, LDPC_RESET_NB};
  localparam [31:0] RESET_MB = {27'd0, LDPC_RESET_MB};
  localparam [31:0] RESET_BEATS = (RESET_NB * RESET_Z + LDPC_BEAT_LLRS - 1) / LDPC_BEAT_LLRS;
  localparam [31:0] RESET_LAST = RESET_BEATS - 1;
  localparam [31:0] RESET_INFO = (RESET_NB - RESET_MB) * RESET_Z;

  wire [N_W-1:0] new_n = new_nb * new_z;
  wire [LDPC_IN_BEAT_W-1:0] new_last_beat = new_n[N_W-1:4] + {{(LDPC_IN_BEAT_W - 1) {1'b0}}, |new_n[3:0]} - 1'b1;
  wire [LDPC_NB_W-1:0] new_kb = new_nb - {1'b0, new_mb};
  wire [LDPC_K_W-1:0] new_k = new_kb * new_z;

  wire [LDPC_PROFILES-1:0] enable;
  wire [LDPC_PROFILES-1:0] busy;
  wire [LDPC_PROFILES*32-1:0] cfg_word;
  wire [LDPC_PROFILES*32-1:0] dec_word;
  wire locked = enable[prof] || busy[prof];
  wire write = acc_req_i && acc_write_i;
  wire                      refused = (is_cfg && (locked || !cfg_legal)) || (is_dec && (locked || !dec_legal)) ||
      (is_table && locked);

  // profiles
  genvar p;
  generate
    for (p = 0; p < LDPC_PROFILES; p = p + 1) begin : g_prof
      localparam [LDPC_PROF_W-1:0] PROF_ID = p;

      reg  [      LDPC_Z_W-1:0] z_q;
      reg  [     LDPC_NB_W-1:0] nb_q;
      reg  [     LDPC_MB_W-1:0] mb_q;
      reg  [   LDPC_ITER_W-1:0] iter_q;
      reg                       et_q;
      reg  [ LDPC_OFFSET_W-1:0] offset_q;
      reg                       enable_q;
      reg  [LDPC_IN_BEAT_W-1:0] last_beat_q;
      reg  [      LDPC_K_W-1:0] k_q;
      reg  [        BUSY_W-1:0] count_q;

      wire                      mine = write && !refused && prof == PROF_ID;
      wire                      enter = hdr_accept_i && hdr_prof_i == PROF_ID;
      wire                      leave = st_depart_i && st_prof_i == PROF_ID;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          z_q         <= LDPC_RESET_Z;
          nb_q        <= LDPC_RESET_NB;
          mb_q        <= LDPC_RESET_MB;
          iter_q      <= LDPC_RESET_ITER;
          et_q        <= 1'b0;
          offset_q    <= LDPC_RESET_OFFSET;
          enable_q    <= 1'b0;
          count_q     <= {BUSY_W{1'b0}};
          last_beat_q <= RESET_LAST[LDPC_IN_BEAT_W-1:0];
          k_q         <= RESET_INFO[LDPC_K_W-1:0];
        end else begin
          if (mine && is_cfg) begin
            z_q <= new_z;
            nb_q <= new_nb;
            mb_q <= new_mb;
            last_beat_q <= new_last_beat;
            k_q <= new_k;
          end
          if (mine && is_dec) begin
            iter_q   <= new_iter;
            et_q     <= acc_wdata_i[LDPC_DEC_ET];
            offset_q <= acc_wdata_i[LDPC_DEC_OFFSET_LSB+:LDPC_OFFSET_W];
          end
          if (mine && is_ctrl) begin
            enable_q <= acc_wdata_i[LDPC_PCTRL_ENABLE];
          end

          // count packets from header to status beat
          if (enter && !leave) begin
            count_q <= count_q + 1'b1;
          end else if (leave && !enter) begin
            count_q <= count_q - 1'b1;
          end
        end
      end

      assign enable[p] = enable_q;
      assign busy[p] = count_q != 0;
      assign cfg_word[p*32+:32] = {11'd0, mb_q, 2'd0, nb_q, 1'b0, z_q};
      assign dec_word[p*32+:32] = {18'd0, offset_q, 3'd0, et_q, 2'd0, iter_q};
      assign prof_last_beat_o[p*LDPC_IN_BEAT_W+:LDPC_IN_BEAT_W] = last_beat_q;
      assign prof_k_o[p*LDPC_K_W+:LDPC_K_W] = k_q;
      assign prof_params_o[p*LDPC_PAR_W+:LDPC_PAR_W] = {
        PROF_ID, offset_q, et_q, iter_q, mb_q, nb_q, z_q
      };
    end
  endgenerate

  // table copies, written by broadcast and read by the registers from copy 0
  wire [LDPC_TE_W-1:0] entry_word = {
    acc_wdata_i[LDPC_TENT_LAST],
    acc_wdata_i[LDPC_TENT_SHIFT_LSB+:LDPC_SHIFT_W],
    acc_wdata_i[LDPC_TENT_COL_LSB+:LDPC_COL_W]
  };
  wire [LDPC_TADDR_W-1:0] entry_addr = {prof, entry};
  wire table_write = write && is_table && !locked;
  wire table_read = acc_req_i && !acc_write_i && is_table;
  wire [LDPC_TE_W-1:0] copy0_data;

  genvar c;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_copy
      wire                    take = table_write || (table_read && c == 0);
      wire [LDPC_TADDR_W-1:0] addr = take ? entry_addr : tbl_addr_i[c*LDPC_TADDR_W+:LDPC_TADDR_W];

      rb_ram_1p #(
          .DEPTH(COPY_DEPTH),
          .WIDTH(LDPC_TE_W)
      ) u_copy (
          .clk        (clk),
          .ram_en_i   (take || tbl_req_i[c]),
          .ram_we_i   (table_write),
          .ram_addr_i (addr),
          .ram_wdata_i(entry_word),
          .ram_rdata_o(tbl_data_o[c*LDPC_TE_W+:LDPC_TE_W])
      );

      assign tbl_gnt_o[c] = !take;
    end
  endgenerate

  assign copy0_data = tbl_data_o[LDPC_TE_W-1:0];

  // answer one clock after the request, table reads from the copy's output
  reg        done_q;
  reg        err_q;
  reg        from_copy_q;
  reg [31:0] rdata_q;
  reg [31:0] read_word;

  always @(*) begin
    if (is_cfg) begin
      read_word = cfg_word[prof*32+:32];
    end else if (is_dec) begin
      read_word = dec_word[prof*32+:32];
    end else begin
      read_word = {30'd0, busy[prof], enable[prof]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q      <= 1'b0;
      err_q       <= 1'b0;
      from_copy_q <= 1'b0;
      rdata_q     <= 32'd0;
    end else begin
      done_q      <= acc_req_i;
      err_q       <= acc_req_i && acc_write_i && refused;
      from_copy_q <= table_read;
      if (acc_req_i) begin
        rdata_q <= acc_write_i ? 32'd0 : read_word;
      end
    end
  end

  wire [31:0] copy0_word = {
    15'd0,
    copy0_data[LDPC_TE_LAST],
    2'd0,
    copy0_data[LDPC_TE_SHIFT_LSB+:LDPC_SHIFT_W],
    3'd0,
    copy0_data[LDPC_TE_COL_LSB+:LDPC_COL_W]
  };

  assign acc_done_o    = done_q;
  assign acc_err_o     = err_q;
  assign acc_rdata_o   = from_copy_q ? copy0_word : rdata_q;
  assign prof_enable_o = enable;
  assign prof_busy_o   = busy;

endmodule
