// ============================================================================
// frc_memport_tb_pkg.sv : transaction classes for the memory port test
// ============================================================================

package frc_memport_tb_pkg;

  import frc_mem_pkg::*;

  typedef logic [AxiAddrBits-6:0] beat_addr_t;

  // A read as granted to a client, with the data it must return
  class rd_txn;
    int unsigned       client;
    int unsigned       tag;
    frc_addr_t         addr;
    int unsigned       len;
    logic        [3:0] qos;
    frc_resp_e         resp;
    frc_data_t         data        [];
    bit                known       [];
    int unsigned       beat;
    longint            grant_cycle;
  endclass

  // A write burst from creation by its client to its response
  class wr_burst;
    int unsigned                   client;
    int unsigned                   tag;
    frc_addr_t                     addr;
    int unsigned                   len;
    frc_resp_e                     resp;
    frc_data_t                     data            [];
    logic        [AxiStrbBits-1:0] strb            [];
    longint                        req_cycle           = -1;
    longint                        first_data_cycle    = -1;
    longint                        data_cycle          = -1;
    longint                        aw_cycle            = -1;
    longint                        aw_hs_cycle         = -1;
    longint                        b_cycle             = -1;
    int unsigned                   data_beat           = 0;
    int unsigned                   w_beat              = 0;
    bit                            touched             = 1'b0;
  endclass

  // A read accepted by the slave model
  class ar_entry;
    frc_axi_id_t id;
    frc_addr_t   addr;
    int unsigned len;
    int unsigned beat;
    longint      ready;
  endclass

  // A write response waiting in the slave model
  class b_entry;
    frc_axi_id_t id;
    wr_burst     burst;
    longint      ready;
  endclass

endpackage
