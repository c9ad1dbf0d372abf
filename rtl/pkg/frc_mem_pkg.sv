// ============================================================================
// frc_mem_pkg.sv : AXI4 channels and memory client types
// ============================================================================

package frc_mem_pkg;

  // Package constants serve every unit, both builds and the testbench, so a
  // given build leaves some of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // AXI4 master
  // ==========================================================================
  localparam int unsigned AxiAddrBits   = 40;
  localparam int unsigned AxiDataBits   = 256;
  localparam int unsigned AxiStrbBits   = AxiDataBits / 8;
  localparam int unsigned AxiIdBits     = 6;
  localparam int unsigned AxiLenBits    = 8;
  localparam int unsigned AxiBeatBytes  = AxiDataBits / 8;
  localparam int unsigned MaxReadsOut   = 32;

  typedef logic [AxiAddrBits-1:0] frc_addr_t;
  typedef logic [AxiAddrBits-frc_pkg::PageBits-1:0] frc_page_t;
  typedef logic [AxiDataBits-1:0] frc_data_t;
  typedef logic [AxiIdBits-1:0] frc_axi_id_t;

  typedef enum logic [1:0] {
    FRC_RESP_OKAY   = 2'b00,
    FRC_RESP_EXOKAY = 2'b01,
    FRC_RESP_SLVERR = 2'b10,
    FRC_RESP_DECERR = 2'b11
  } frc_resp_e;

  typedef struct packed {
    frc_axi_id_t           id;
    frc_addr_t             addr;
    logic [AxiLenBits-1:0] len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } frc_axi_ax_t;

  typedef struct packed {
    frc_data_t              data;
    logic [AxiStrbBits-1:0] strb;
    logic                   last;
  } frc_axi_w_t;

  typedef struct packed {
    frc_axi_id_t id;
    frc_resp_e   resp;
  } frc_axi_b_t;

  typedef struct packed {
    frc_axi_id_t id;
    frc_data_t   data;
    frc_resp_e   resp;
    logic        last;
  } frc_axi_r_t;

  // ==========================================================================
  // Memory port clients
  // ==========================================================================
  // ARID is {0, tag[4:0]} for the cache and {1, client, tag[3:0]} for the
  // other read clients. AWID is {client, tag[3:0]} with client in two bits.
  typedef enum logic [1:0] {
    FRC_RD_CACHE  = 2'd0,
    FRC_RD_RESCUE = 2'd1,
    FRC_RD_COARSE = 2'd2
  } frc_rd_client_e;

  typedef enum logic [0:0] {
    FRC_WR_CAPTURE = 1'd0,
    FRC_WR_COARSE  = 1'd1
  } frc_wr_client_e;

  localparam int unsigned NumRdClients  = 3;
  localparam int unsigned NumWrClients  = 2;
  localparam int unsigned TagBits       = 5;
  localparam int unsigned CacheTags     = 32;
  localparam int unsigned OtherTags     = 16;

  // Cache reads in flight while a first-band rescue read is on its way
  localparam int unsigned RescueCacheReads = 4;

  typedef logic [TagBits-1:0] frc_tag_t;

  // A burst of len + 1 full beats, INCR, never across a 4 KiB page
  typedef struct packed {
    frc_addr_t             addr;
    logic [AxiLenBits-1:0] len;
    frc_tag_t              tag;
  } frc_mem_req_t;

  typedef struct packed {
    frc_tag_t  tag;
    frc_data_t data;
    frc_resp_e resp;
    logic      last;
  } frc_rd_rsp_t;

  typedef struct packed {
    frc_data_t              data;
    logic [AxiStrbBits-1:0] strb;
    logic                   last;
  } frc_wr_data_t;

  typedef struct packed {
    frc_tag_t  tag;
    frc_resp_e resp;
  } frc_wr_rsp_t;

  // ==========================================================================
  // Frame buffer pages
  // ==========================================================================
  // First tile page and first quarter-line page of a buffer, as captured
  typedef struct packed {
    frc_page_t fb_page;
    frc_page_t qtr_page;
  } frc_buf_pages_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
