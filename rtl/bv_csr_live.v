module bv_csr_live (
    sel_gcnt,
    sel_qcnt,
    sel_total,
    sel_pool_use,
    entry,
    field,
    index,
    acct_g_res_use,
    acct_g_sh_use,
    acct_g_hr_use,
    acct_q_res_use,
    acct_q_sh_use,
    acct_in_total,
    acct_out_total,
    acct_in_sh_use,
    acct_out_sh_use,
    acct_hr_use,
    ecn_q_ewma,
    pfc_xoff,
    rd_data
);

  parameter NUM_PORTS = 4;
  parameter NUM_PRIOS = 8;
  parameter NUM_CELLS = 16384;
  parameter ENTRY_W = 3;
  parameter FIELD_W = 8;
  parameter INDEX_W = 6;

  `include "bv_defs.vh"
  `include "bv_widths.vh"

  localparam [FIELD_W-1:0] TOTAL_IN = 0;
  localparam [FIELD_W-1:0] TOTAL_OUT = 4;
  localparam XOFF_W = 1;

  input sel_gcnt;
  input sel_qcnt;
  input sel_total;
  input sel_pool_use;
  input [ENTRY_W-1:0] entry;
  input [FIELD_W-1:0] field;
  input [INDEX_W-1:0] index;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_res_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_sh_use;
  input [NUM_GROUPS*CNT_W-1:0] acct_g_hr_use;
  input [NUM_QUEUES*CNT_W-1:0] acct_q_res_use;
  input [NUM_QUEUES*CNT_W-1:0] acct_q_sh_use;
  input [NUM_PORTS*CNT_W-1:0] acct_in_total;
  input [NUM_PORTS*CNT_W-1:0] acct_out_total;
  input [CNT_W-1:0] acct_in_sh_use;
  input [CNT_W-1:0] acct_out_sh_use;
  input [CNT_W-1:0] acct_hr_use;
  input [NUM_QUEUES*EWMA_W-1:0] ecn_q_ewma;
  input [NUM_GROUPS-1:0] pfc_xoff;
  output [APB_DATA_W-1:0] rd_data;

  // the decode has already rejected entries outside the build
  reg [APB_DATA_W-1:0] gcnt_word;
  reg [APB_DATA_W-1:0] qcnt_word;
  reg [APB_DATA_W-1:0] total_word;
  reg [APB_DATA_W-1:0] pool_word;

  always @(*) begin
    gcnt_word = {APB_DATA_W{1'b0}};
    case (field)
      GCNT_RESERVE_USE[FIELD_W-1:0]: gcnt_word[CNT_W-1:0] = acct_g_res_use[index*CNT_W+:CNT_W];
      GCNT_SHARED_USE[FIELD_W-1:0]: gcnt_word[CNT_W-1:0] = acct_g_sh_use[index*CNT_W+:CNT_W];
      GCNT_HDRM_USE[FIELD_W-1:0]: gcnt_word[CNT_W-1:0] = acct_g_hr_use[index*CNT_W+:CNT_W];
      GCNT_STATE[FIELD_W-1:0]: gcnt_word[GSTATE_XOFF_BIT] = pfc_xoff[index*XOFF_W+:XOFF_W];
      default: gcnt_word = {APB_DATA_W{1'b0}};
    endcase
  end

  always @(*) begin
    qcnt_word = {APB_DATA_W{1'b0}};
    case (field)
      QCNT_RESERVE_USE[FIELD_W-1:0]: qcnt_word[CNT_W-1:0] = acct_q_res_use[index*CNT_W+:CNT_W];
      QCNT_SHARED_USE[FIELD_W-1:0]: qcnt_word[CNT_W-1:0] = acct_q_sh_use[index*CNT_W+:CNT_W];
      QCNT_EWMA[FIELD_W-1:0]: qcnt_word[EWMA_W-1:0] = ecn_q_ewma[index*EWMA_W+:EWMA_W];
      default: qcnt_word = {APB_DATA_W{1'b0}};
    endcase
  end

  always @(*) begin
    total_word = {APB_DATA_W{1'b0}};
    case (field)
      TOTAL_IN:  total_word[CNT_W-1:0] = acct_in_total[entry*CNT_W+:CNT_W];
      TOTAL_OUT: total_word[CNT_W-1:0] = acct_out_total[entry*CNT_W+:CNT_W];
      default:   total_word = {APB_DATA_W{1'b0}};
    endcase
  end

  always @(*) begin
    pool_word = {APB_DATA_W{1'b0}};
    case (field)
      REG_SHARED_USE_IN[FIELD_W-1:0]: pool_word[CNT_W-1:0] = acct_in_sh_use;
      REG_SHARED_USE_OUT[FIELD_W-1:0]: pool_word[CNT_W-1:0] = acct_out_sh_use;
      REG_HDRM_POOL_USE[FIELD_W-1:0]: pool_word[CNT_W-1:0] = acct_hr_use;
      default: pool_word = {APB_DATA_W{1'b0}};
    endcase
  end

  assign rd_data = ({APB_DATA_W{sel_gcnt}} & gcnt_word)
      | ({APB_DATA_W{sel_qcnt}} & qcnt_word)
      | ({APB_DATA_W{sel_total}} & total_word)
      | ({APB_DATA_W{sel_pool_use}} & pool_word);

endmodule
