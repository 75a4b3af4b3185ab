// Memory encryption engine top

module imc_mee_top
  import imc_mee_pkg::*;
#(
  parameter int unsigned CTR_ENTRIES = 256,
  parameter int unsigned TAG_ENTRIES = 512,
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 96,
  parameter int unsigned CTR_MSHRS = 16,
  parameter int unsigned TAG_MSHRS = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic [ID_W-1:0] i_up_awid,
  input  logic [ADDR_W-1:0] i_up_awaddr,
  input  logic [7:0] i_up_awlen,
  input  logic [2:0] i_up_awsize,
  input  logic [1:0] i_up_awburst,
  input  logic i_up_awlock,
  input  logic [3:0] i_up_awcache,
  input  logic [2:0] i_up_awprot,
  input  logic [3:0] i_up_awqos,
  input  logic i_up_awvalid,
  output logic o_up_awready,
  input  logic [DATA_W-1:0] i_up_wdata,
  input  logic [STRB_W-1:0] i_up_wstrb,
  input  logic i_up_wlast,
  input  logic i_up_wvalid,
  output logic o_up_wready,
  output logic [ID_W-1:0] o_up_bid,
  output logic [1:0] o_up_bresp,
  output logic o_up_bvalid,
  input  logic i_up_bready,
  input  logic [ID_W-1:0] i_up_arid,
  input  logic [ADDR_W-1:0] i_up_araddr,
  input  logic [7:0] i_up_arlen,
  input  logic [2:0] i_up_arsize,
  input  logic [1:0] i_up_arburst,
  input  logic i_up_arlock,
  input  logic [3:0] i_up_arcache,
  input  logic [2:0] i_up_arprot,
  input  logic [3:0] i_up_arqos,
  input  logic i_up_arvalid,
  output logic o_up_arready,
  output logic [ID_W-1:0] o_up_rid,
  output logic [DATA_W-1:0] o_up_rdata,
  output logic [1:0] o_up_rresp,
  output logic o_up_rlast,
  output logic o_up_rvalid,
  input  logic i_up_rready,

  output logic [ID_W-1:0] o_dn_awid,
  output logic [ADDR_W-1:0] o_dn_awaddr,
  output logic [7:0] o_dn_awlen,
  output logic [2:0] o_dn_awsize,
  output logic [1:0] o_dn_awburst,
  output logic o_dn_awlock,
  output logic [3:0] o_dn_awcache,
  output logic [2:0] o_dn_awprot,
  output logic [3:0] o_dn_awqos,
  output logic o_dn_awvalid,
  input  logic i_dn_awready,
  output logic [DATA_W-1:0] o_dn_wdata,
  output logic [STRB_W-1:0] o_dn_wstrb,
  output logic o_dn_wlast,
  output logic o_dn_wvalid,
  input  logic i_dn_wready,
  input  logic [ID_W-1:0] i_dn_bid,
  input  logic [1:0] i_dn_bresp,
  input  logic i_dn_bvalid,
  output logic o_dn_bready,
  output logic [ID_W-1:0] o_dn_arid,
  output logic [ADDR_W-1:0] o_dn_araddr,
  output logic [7:0] o_dn_arlen,
  output logic [2:0] o_dn_arsize,
  output logic [1:0] o_dn_arburst,
  output logic o_dn_arlock,
  output logic [3:0] o_dn_arcache,
  output logic [2:0] o_dn_arprot,
  output logic [3:0] o_dn_arqos,
  output logic o_dn_arvalid,
  input  logic i_dn_arready,
  input  logic [ID_W-1:0] i_dn_rid,
  input  logic [DATA_W-1:0] i_dn_rdata,
  input  logic [1:0] i_dn_rresp,
  input  logic i_dn_rlast,
  input  logic i_dn_rvalid,
  output logic o_dn_rready,

  input  logic i_apb_psel,
  input  logic i_apb_penable,
  input  logic i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [APB_DATA_W-1:0] i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input  logic [2:0] i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic o_apb_pready,
  output logic o_apb_pslverr,

  output logic o_irq
);

  localparam int unsigned DN_SOURCES = 4;
  localparam int unsigned AES_SOURCES = 3;
  localparam int unsigned ERR_PORTS = 8;

  // Configuration and commands
  mee_cfg_t cfg;
  logic [KEY_W-1:0] key;
  logic key_load;
  logic key_busy;
  logic key_done;
  logic init_start;
  logic init_busy;
  logic init_done;
  logic init_error;
  logic flush_start;
  logic flush_busy;
  logic flush_done;
  logic flush_error;
  logic init_clear;
  logic engine_clear;
  logic ctr_flush_start;
  logic ctr_flush_done;
  logic ctr_flush_error;
  logic tag_flush_start;
  logic tag_flush_done;
  logic tag_flush_error;
  logic [HASH_POWERS-1:0][MAC_W-1:0] hash_pow;
  logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] root;

  // Counter cache requests
  logic ctr_req_valid;
  ctr_req_t ctr_req;
  logic ctr_req_ready;
  logic ctr_rsp_valid;
  ctr_rsp_t ctr_rsp;
  logic leaf_req_valid;
  ctr_leaf_req_t leaf_req;
  logic leaf_req_ready;
  logic leaf_rsp_valid;
  ctr_leaf_rsp_t leaf_rsp;

  // Tag cache requests
  logic tag_req_valid;
  tag_req_t tag_req;
  logic tag_req_ready;
  logic tag_rsp_valid;
  tag_rsp_t tag_rsp;
  logic rk_tag_req_valid;
  tag_req_t rk_tag_req;
  logic rk_tag_req_ready;
  logic rk_tag_rsp_valid;
  tag_rsp_t rk_tag_rsp;

  // AES requests by source
  logic [AES_SOURCES-1:0] aes_req_valid;
  aes_req_t [AES_SOURCES-1:0] aes_req;
  logic [AES_SOURCES-1:0] aes_req_ready;
  logic aes_rsp_valid;
  aes_rsp_t aes_rsp;

  // Downstream requests by source
  logic [DN_SOURCES-1:0] dn_rd_valid;
  dn_rd_req_t [DN_SOURCES-1:0] dn_rd;
  logic [DN_SOURCES-1:0] dn_rd_ready;
  logic [DN_SOURCES-1:0] dn_wr_valid;
  dn_wr_req_t [DN_SOURCES-1:0] dn_wr;
  logic [DN_SOURCES-1:0] dn_wr_ready;
  logic dn_early_valid;
  dn_early_t dn_early;
  logic dn_rsp_valid;
  dn_rd_rsp_t dn_rsp;
  logic dn_sig_valid;
  dn_sig_t dn_sig;
  logic dn_b_valid;
  dn_b_t dn_b;

  // Re-encryption handshakes
  logic rekey_req_valid;
  rekey_req_t rekey_req;
  logic rekey_req_ready;
  rekey_lock_t [REKEY_SLOTS-1:0] rekey_lock;
  logic [REKEY_SLOTS-1:0] rekey_drained;
  logic rekey_done_valid;
  rekey_done_t rekey_done;

  // Reports, events and idle
  err_rpt_t [ERR_PORTS-1:0] err;
  perf_evt_t perf;
  logic up_idle;
  logic ctr_idle;
  logic tag_idle;
  logic dn_idle;
  logic rekey_idle;
  logic idle;

  assign idle = up_idle & ctr_idle & tag_idle & dn_idle & rekey_idle;

  // Drop both caches and the root at INIT, and at KEY_LOAD so that nothing of the
  // old key's tree is ever written under the new key
  assign init_clear = engine_clear | key_load;

  // Upstream slave and line trackers
  imc_mee_up_axi #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_up (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_up_awid(i_up_awid),
    .i_up_awaddr(i_up_awaddr),
    .i_up_awlen(i_up_awlen),
    .i_up_awsize(i_up_awsize),
    .i_up_awburst(i_up_awburst),
    .i_up_awvalid(i_up_awvalid),
    .o_up_awready(o_up_awready),
    .i_up_wdata(i_up_wdata),
    .i_up_wstrb(i_up_wstrb),
    .i_up_wlast(i_up_wlast),
    .i_up_wvalid(i_up_wvalid),
    .o_up_wready(o_up_wready),
    .o_up_bid(o_up_bid),
    .o_up_bresp(o_up_bresp),
    .o_up_bvalid(o_up_bvalid),
    .i_up_bready(i_up_bready),
    .i_up_arid(i_up_arid),
    .i_up_araddr(i_up_araddr),
    .i_up_arlen(i_up_arlen),
    .i_up_arsize(i_up_arsize),
    .i_up_arburst(i_up_arburst),
    .i_up_arvalid(i_up_arvalid),
    .o_up_arready(o_up_arready),
    .o_up_rid(o_up_rid),
    .o_up_rdata(o_up_rdata),
    .o_up_rresp(o_up_rresp),
    .o_up_rlast(o_up_rlast),
    .o_up_rvalid(o_up_rvalid),
    .i_up_rready(i_up_rready),
    .o_ctr_req_valid(ctr_req_valid),
    .o_ctr_req(ctr_req),
    .i_ctr_req_ready(ctr_req_ready),
    .i_ctr_rsp_valid(ctr_rsp_valid),
    .i_ctr_rsp(ctr_rsp),
    .o_tag_req_valid(tag_req_valid),
    .o_tag_req(tag_req),
    .i_tag_req_ready(tag_req_ready),
    .i_tag_rsp_valid(tag_rsp_valid),
    .i_tag_rsp(tag_rsp),
    .o_aes_req_valid(aes_req_valid[AES_SRC_UP]),
    .o_aes_req(aes_req[AES_SRC_UP]),
    .i_aes_req_ready(aes_req_ready[AES_SRC_UP]),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp(aes_rsp),
    .o_dn_rd_valid(dn_rd_valid[DN_SRC_UP]),
    .o_dn_rd(dn_rd[DN_SRC_UP]),
    .i_dn_rd_ready(dn_rd_ready[DN_SRC_UP]),
    .i_dn_early_valid(dn_early_valid),
    .i_dn_early(dn_early),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid[DN_SRC_UP]),
    .o_dn_wr(dn_wr[DN_SRC_UP]),
    .i_dn_wr_ready(dn_wr_ready[DN_SRC_UP]),
    .i_dn_sig_valid(dn_sig_valid),
    .i_dn_sig(dn_sig),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .o_rekey_req_valid(rekey_req_valid),
    .o_rekey_req(rekey_req),
    .i_rekey_req_ready(rekey_req_ready),
    .i_rekey_lock(rekey_lock),
    .o_rekey_drained(rekey_drained),
    .i_rekey_done_valid(rekey_done_valid),
    .i_rekey_done(rekey_done),
    .o_err_rd(err[0]),
    .o_err_wr(err[1]),
    .o_evt_read(perf.read),
    .o_evt_write(perf.write),
    .o_evt_bypass(perf.bypass),
    .o_idle(up_idle)
  );

  // Counter cache and tree walker
  imc_mee_ctr_cache #(
    .ENTRIES(CTR_ENTRIES),
    .MSHRS(CTR_MSHRS)
  ) u_ctr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_req_valid(ctr_req_valid),
    .i_req(ctr_req),
    .o_req_ready(ctr_req_ready),
    .o_rsp_valid(ctr_rsp_valid),
    .o_rsp(ctr_rsp),
    .i_leaf_req_valid(leaf_req_valid),
    .i_leaf_req(leaf_req),
    .o_leaf_req_ready(leaf_req_ready),
    .o_leaf_rsp_valid(leaf_rsp_valid),
    .o_leaf_rsp(leaf_rsp),
    .o_aes_req_valid(aes_req_valid[AES_SRC_CTR]),
    .o_aes_req(aes_req[AES_SRC_CTR]),
    .i_aes_req_ready(aes_req_ready[AES_SRC_CTR]),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp(aes_rsp),
    .o_dn_rd_valid(dn_rd_valid[DN_SRC_CTR]),
    .o_dn_rd(dn_rd[DN_SRC_CTR]),
    .i_dn_rd_ready(dn_rd_ready[DN_SRC_CTR]),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid[DN_SRC_CTR]),
    .o_dn_wr(dn_wr[DN_SRC_CTR]),
    .i_dn_wr_ready(dn_wr_ready[DN_SRC_CTR]),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .i_init_clear(init_clear),
    .i_flush_start(ctr_flush_start),
    .o_flush_done(ctr_flush_done),
    .o_flush_error(ctr_flush_error),
    .o_root(root),
    .o_err_rd(err[2]),
    .o_err_wr(err[3]),
    .o_evt_miss(perf.ctr_miss),
    .o_idle(ctr_idle)
  );

  // Tag cache
  imc_mee_tag_cache #(
    .ENTRIES(TAG_ENTRIES),
    .MSHRS(TAG_MSHRS)
  ) u_tag (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_req_valid(tag_req_valid),
    .i_req(tag_req),
    .o_req_ready(tag_req_ready),
    .o_rsp_valid(tag_rsp_valid),
    .o_rsp(tag_rsp),
    .i_rk_req_valid(rk_tag_req_valid),
    .i_rk_req(rk_tag_req),
    .o_rk_req_ready(rk_tag_req_ready),
    .o_rk_rsp_valid(rk_tag_rsp_valid),
    .o_rk_rsp(rk_tag_rsp),
    .o_dn_rd_valid(dn_rd_valid[DN_SRC_TAG]),
    .o_dn_rd(dn_rd[DN_SRC_TAG]),
    .i_dn_rd_ready(dn_rd_ready[DN_SRC_TAG]),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid[DN_SRC_TAG]),
    .o_dn_wr(dn_wr[DN_SRC_TAG]),
    .i_dn_wr_ready(dn_wr_ready[DN_SRC_TAG]),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .i_init_clear(init_clear),
    .i_flush_start(tag_flush_start),
    .o_flush_done(tag_flush_done),
    .o_flush_error(tag_flush_error),
    .o_err_rd(err[4]),
    .o_err_wr(err[5]),
    .o_evt_miss(perf.tag_miss),
    .o_idle(tag_idle)
  );

  // AES engine
  imc_mee_aes_engine #(
    .SOURCES(AES_SOURCES)
  ) u_aes (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_key(key),
    .i_key_load(key_load),
    .o_key_busy(key_busy),
    .o_key_done(key_done),
    .o_hash_pow(hash_pow),
    .i_req_valid(aes_req_valid),
    .i_req(aes_req),
    .o_req_ready(aes_req_ready),
    .o_rsp_valid(aes_rsp_valid),
    .o_rsp(aes_rsp)
  );

  // Re-encryption, INIT and FLUSH
  imc_mee_rekey_engine u_rekey (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_init_start(init_start),
    .o_init_busy(init_busy),
    .o_init_done(init_done),
    .o_init_error(init_error),
    .o_init_clear(engine_clear),
    .i_flush_start(flush_start),
    .o_flush_busy(flush_busy),
    .o_flush_done(flush_done),
    .o_flush_error(flush_error),
    .o_ctr_flush_start(ctr_flush_start),
    .i_ctr_flush_done(ctr_flush_done),
    .i_ctr_flush_error(ctr_flush_error),
    .o_tag_flush_start(tag_flush_start),
    .i_tag_flush_done(tag_flush_done),
    .i_tag_flush_error(tag_flush_error),
    .i_rekey_req_valid(rekey_req_valid),
    .i_rekey_req(rekey_req),
    .o_rekey_req_ready(rekey_req_ready),
    .o_rekey_lock(rekey_lock),
    .i_rekey_drained(rekey_drained),
    .o_rekey_done_valid(rekey_done_valid),
    .o_rekey_done(rekey_done),
    .o_leaf_req_valid(leaf_req_valid),
    .o_leaf_req(leaf_req),
    .i_leaf_req_ready(leaf_req_ready),
    .i_leaf_rsp_valid(leaf_rsp_valid),
    .i_leaf_rsp(leaf_rsp),
    .o_tag_req_valid(rk_tag_req_valid),
    .o_tag_req(rk_tag_req),
    .i_tag_req_ready(rk_tag_req_ready),
    .i_tag_rsp_valid(rk_tag_rsp_valid),
    .i_tag_rsp(rk_tag_rsp),
    .o_aes_req_valid(aes_req_valid[AES_SRC_REKEY]),
    .o_aes_req(aes_req[AES_SRC_REKEY]),
    .i_aes_req_ready(aes_req_ready[AES_SRC_REKEY]),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp(aes_rsp),
    .o_dn_rd_valid(dn_rd_valid[DN_SRC_REKEY]),
    .o_dn_rd(dn_rd[DN_SRC_REKEY]),
    .i_dn_rd_ready(dn_rd_ready[DN_SRC_REKEY]),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid[DN_SRC_REKEY]),
    .o_dn_wr(dn_wr[DN_SRC_REKEY]),
    .i_dn_wr_ready(dn_wr_ready[DN_SRC_REKEY]),
    .i_dn_sig_valid(dn_sig_valid),
    .i_dn_sig(dn_sig),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .o_err_rd(err[6]),
    .o_err_wr(err[7]),
    .o_evt_rekey(perf.rekey),
    .o_idle(rekey_idle)
  );

  // Downstream master with the verify and sign tag units
  imc_mee_dn_axi #(
    .SOURCES(DN_SOURCES)
  ) u_dn (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_hash_pow(hash_pow),
    .i_rd_valid(dn_rd_valid),
    .i_rd(dn_rd),
    .o_rd_ready(dn_rd_ready),
    .o_early_valid(dn_early_valid),
    .o_early(dn_early),
    .o_rsp_valid(dn_rsp_valid),
    .o_rsp(dn_rsp),
    .i_wr_valid(dn_wr_valid),
    .i_wr(dn_wr),
    .o_wr_ready(dn_wr_ready),
    .o_sig_valid(dn_sig_valid),
    .o_sig(dn_sig),
    .o_b_valid(dn_b_valid),
    .o_b(dn_b),
    .o_dn_awid(o_dn_awid),
    .o_dn_awaddr(o_dn_awaddr),
    .o_dn_awlen(o_dn_awlen),
    .o_dn_awsize(o_dn_awsize),
    .o_dn_awburst(o_dn_awburst),
    .o_dn_awlock(o_dn_awlock),
    .o_dn_awcache(o_dn_awcache),
    .o_dn_awprot(o_dn_awprot),
    .o_dn_awqos(o_dn_awqos),
    .o_dn_awvalid(o_dn_awvalid),
    .i_dn_awready(i_dn_awready),
    .o_dn_wdata(o_dn_wdata),
    .o_dn_wstrb(o_dn_wstrb),
    .o_dn_wlast(o_dn_wlast),
    .o_dn_wvalid(o_dn_wvalid),
    .i_dn_wready(i_dn_wready),
    .i_dn_bid(i_dn_bid),
    .i_dn_bresp(i_dn_bresp),
    .i_dn_bvalid(i_dn_bvalid),
    .o_dn_bready(o_dn_bready),
    .o_dn_arid(o_dn_arid),
    .o_dn_araddr(o_dn_araddr),
    .o_dn_arlen(o_dn_arlen),
    .o_dn_arsize(o_dn_arsize),
    .o_dn_arburst(o_dn_arburst),
    .o_dn_arlock(o_dn_arlock),
    .o_dn_arcache(o_dn_arcache),
    .o_dn_arprot(o_dn_arprot),
    .o_dn_arqos(o_dn_arqos),
    .o_dn_arvalid(o_dn_arvalid),
    .i_dn_arready(i_dn_arready),
    .i_dn_rid(i_dn_rid),
    .i_dn_rdata(i_dn_rdata),
    .i_dn_rresp(i_dn_rresp),
    .i_dn_rlast(i_dn_rlast),
    .i_dn_rvalid(i_dn_rvalid),
    .o_dn_rready(o_dn_rready),
    .o_idle(dn_idle)
  );

  // Registers
  imc_mee_regs #(
    .ERR_PORTS(ERR_PORTS)
  ) u_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_apb_psel(i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite(i_apb_pwrite),
    .i_apb_paddr(i_apb_paddr),
    .i_apb_pwdata(i_apb_pwdata),
    .i_apb_pstrb(i_apb_pstrb),
    .i_apb_pprot(i_apb_pprot),
    .o_apb_prdata(o_apb_prdata),
    .o_apb_pready(o_apb_pready),
    .o_apb_pslverr(o_apb_pslverr),
    .o_cfg(cfg),
    .o_key(key),
    .o_key_load(key_load),
    .i_key_busy(key_busy),
    .i_key_done(key_done),
    .o_init_start(init_start),
    .i_init_busy(init_busy),
    .i_init_done(init_done),
    .i_init_error(init_error),
    .o_flush_start(flush_start),
    .i_flush_busy(flush_busy),
    .i_flush_done(flush_done),
    .i_flush_error(flush_error),
    .i_idle(idle),
    .i_err(err),
    .i_perf(perf),
    .i_root(root),
    .o_irq(o_irq)
  );

  // Unused upstream attributes
  logic unused_attributes;
  assign unused_attributes = ^{i_up_awlock, i_up_awcache, i_up_awprot, i_up_awqos,
                               i_up_arlock, i_up_arcache, i_up_arprot, i_up_arqos};

endmodule
