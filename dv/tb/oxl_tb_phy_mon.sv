// PHY command monitor: column commands per line, for the directed checks
module oxl_tb_phy_mon
  import oxl_pkg::*;
  import oxl_tb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input logic              phy_cmd0_valid,
    input logic [       3:0] phy_cmd0_cmd,
    input logic              phy_cmd1_valid,
    input logic [       3:0] phy_cmd1_cmd,
    input logic [RANK_W-1:0] phy_cmd1_rank,
    input logic [BANK_W-1:0] phy_cmd1_bank,
    input logic [ ROW_W-1:0] phy_cmd1_row,
    input logic [ COL_W-1:0] phy_cmd1_col,
    input logic              phy_cmd1_ap,
    input logic              phy_rd_valid,
    input logic              phy_wr_valid
);

  int unsigned     rd_count      [line_t];
  int unsigned     wr_count      [line_t];
  longint unsigned rd_cycles     [line_t] [$];
  longint unsigned wr_cycles     [line_t] [$];
  int unsigned     rd_total;
  int unsigned     wr_total;
  int unsigned     rd_no_ap;
  int unsigned     wr_no_ap;
  int unsigned     rd_upper_rows;
  int unsigned     rd_returns;
  int unsigned     act_total;
  int unsigned     wr_data_total;

  function automatic void clear();
    rd_count.delete();
    wr_count.delete();
    rd_cycles.delete();
    wr_cycles.delete();
    rd_total = 0;
    wr_total = 0;
    rd_no_ap = 0;
    wr_no_ap = 0;
    rd_upper_rows = 0;
    rd_returns = 0;
    act_total = 0;
    wr_data_total = 0;
  endfunction

  // First RD or WR of a line at or after a cycle, or 0 when there is none
  function automatic longint unsigned first_rd_after(line_t line, longint unsigned from);
    if (rd_cycles.exists(line))
      foreach (rd_cycles[line][i]) if (rd_cycles[line][i] >= from) return rd_cycles[line][i];
    return 0;
  endfunction

  function automatic longint unsigned first_wr_after(line_t line, longint unsigned from);
    if (wr_cycles.exists(line))
      foreach (wr_cycles[line][i]) if (wr_cycles[line][i] >= from) return wr_cycles[line][i];
    return 0;
  endfunction

  function automatic int unsigned reads_of(line_t line);
    return rd_count.exists(line) ? rd_count[line] : 0;
  endfunction

  function automatic int unsigned writes_of(line_t line);
    return wr_count.exists(line) ? wr_count[line] : 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      dram_loc_t loc;
      line_t line;
      loc.rank = phy_cmd1_rank;
      loc.bank = phy_cmd1_bank;
      loc.row = phy_cmd1_row;
      loc.col = phy_cmd1_col;
      line = loc_to_line(loc);
      if (phy_cmd0_valid && phy_cmd0_cmd == CMD_ACT) act_total++;
      if (phy_cmd1_valid && phy_cmd1_cmd == CMD_RD) begin
        rd_count[line] = reads_of(line) + 1;
        rd_cycles[line].push_back(cycle);
        rd_total++;
        if (!phy_cmd1_ap) rd_no_ap++;
        if (phy_cmd1_row[ROW_W-1]) rd_upper_rows++;
      end
      if (phy_cmd1_valid && phy_cmd1_cmd == CMD_WR) begin
        wr_count[line] = writes_of(line) + 1;
        wr_cycles[line].push_back(cycle);
        wr_total++;
        if (!phy_cmd1_ap) wr_no_ap++;
      end
      if (phy_rd_valid) rd_returns++;
      if (phy_wr_valid) wr_data_total++;
    end
  end

endmodule
