// AXI4 channel bundles of the DMA slave and the scalar master ports
package sy_axi_pkg;

  localparam int unsigned ADDR_W = 32;
  localparam int unsigned S_DATA_W = 128;
  localparam int unsigned S_ID_W = 6;
  localparam int unsigned M_DATA_W = 64;
  localparam int unsigned M_ID_W = 4;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } resp_e;

  // SLAVE PORT, 128 BITS
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    burst_e            burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } s_ax_t;

  typedef struct packed {
    logic [S_DATA_W-1:0]   data;
    logic [S_DATA_W/8-1:0] strb;
    logic                  last;
  } s_w_t;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    resp_e             resp;
  } s_b_t;

  typedef struct packed {
    logic [S_ID_W-1:0]   id;
    logic [S_DATA_W-1:0] data;
    resp_e               resp;
    logic                last;
  } s_r_t;

  typedef struct packed {
    s_ax_t aw;
    logic  aw_valid;
    s_w_t  w;
    logic  w_valid;
    logic  b_ready;
    s_ax_t ar;
    logic  ar_valid;
    logic  r_ready;
  } s_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    s_b_t b;
    logic b_valid;
    logic ar_ready;
    s_r_t r;
    logic r_valid;
  } s_rsp_t;

  // MASTER PORT, 64 BITS
  typedef struct packed {
    logic [M_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    burst_e            burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } m_ax_t;

  typedef struct packed {
    logic [M_DATA_W-1:0]   data;
    logic [M_DATA_W/8-1:0] strb;
    logic                  last;
  } m_w_t;

  typedef struct packed {
    logic [M_ID_W-1:0] id;
    resp_e             resp;
  } m_b_t;

  typedef struct packed {
    logic [M_ID_W-1:0]   id;
    logic [M_DATA_W-1:0] data;
    resp_e               resp;
    logic                last;
  } m_r_t;

  typedef struct packed {
    m_ax_t aw;
    logic  aw_valid;
    m_w_t  w;
    logic  w_valid;
    logic  b_ready;
    m_ax_t ar;
    logic  ar_valid;
    logic  r_ready;
  } m_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    m_b_t b;
    logic b_valid;
    logic ar_ready;
    m_r_t r;
    logic r_valid;
  } m_rsp_t;

endpackage
