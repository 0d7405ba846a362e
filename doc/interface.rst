Interface specification
=======================

Ports
-----

All ports are synchronous to ``clk``. ``rst_n`` is asynchronous and active
low. The AXI4 master has 64-bit addresses, 256-bit data and 4-bit IDs. The
AXI4-Lite slave has 16-bit addresses and 32-bit data.

=====================  =========  =====  ===============================================
Port                   Direction  Width  Meaning
=====================  =========  =====  ===============================================
clk                    in         1      clock, 360 MHz
rst_n                  in         1      asynchronous reset, active low
s_axil_awvalid         in         1      AXI4-Lite write address valid
s_axil_awready         out        1      AXI4-Lite write address ready
s_axil_awaddr          in         16     AXI4-Lite write address
s_axil_awprot          in         3      ignored
s_axil_wvalid          in         1      AXI4-Lite write data valid
s_axil_wready          out        1      AXI4-Lite write data ready
s_axil_wdata           in         32     AXI4-Lite write data
s_axil_wstrb           in         4      AXI4-Lite write strobes
s_axil_bvalid          out        1      AXI4-Lite write response valid
s_axil_bready          in         1      AXI4-Lite write response ready
s_axil_bresp           out        2      OKAY or SLVERR
s_axil_arvalid         in         1      AXI4-Lite read address valid
s_axil_arready         out        1      AXI4-Lite read address ready
s_axil_araddr          in         16     AXI4-Lite read address
s_axil_arprot          in         3      ignored
s_axil_rvalid          out        1      AXI4-Lite read data valid
s_axil_rready          in         1      AXI4-Lite read data ready
s_axil_rdata           out        32     AXI4-Lite read data
s_axil_rresp           out        2      OKAY or SLVERR
m_axi_awvalid          out        1      write address valid
m_axi_awready          in         1      write address ready
m_axi_awid             out        4      write ID, one per write client
m_axi_awaddr           out        64     write address
m_axi_awlen            out        8      beats minus one, at most 15
m_axi_awsize           out        3      always 5 (32 bytes)
m_axi_awburst          out        2      always INCR
m_axi_awcache          out        4      always 0011
m_axi_awprot           out        3      always 000
m_axi_wvalid           out        1      write data valid
m_axi_wready           in         1      write data ready
m_axi_wdata            out        256    write data
m_axi_wstrb            out        32     write strobes
m_axi_wlast            out        1      last beat of a burst
m_axi_bvalid           in         1      write response valid
m_axi_bready           out        1      write response ready
m_axi_bid              in         4      write response ID
m_axi_bresp            in         2      write response
m_axi_arvalid          out        1      read address valid
m_axi_arready          in         1      read address ready
m_axi_arid             out        4      read ID, one per read client
m_axi_araddr           out        64     read address
m_axi_arlen            out        8      beats minus one, at most 15
m_axi_arsize           out        3      always 5 (32 bytes)
m_axi_arburst          out        2      always INCR
m_axi_arcache          out        4      always 0011
m_axi_arprot           out        3      always 000
m_axi_rvalid           in         1      read data valid
m_axi_rready           out        1      read data ready
m_axi_rid              in         4      read data ID
m_axi_rdata            in         256    read data
m_axi_rresp            in         2      read response
m_axi_rlast            in         1      last beat of a burst
rr_req_valid           out        1      re-read request valid
rr_req_ready           in         1      re-read request ready
rr_req_id              out        16     re-read id
rr_req_die             out        8      die
rr_req_block           out        16     block
rr_req_page            out        16     page
rr_req_thresh          out        8      threshold set
rr_rsp_valid           in         1      re-read response valid
rr_rsp_ready           out        1      re-read response ready
rr_rsp_id              in         16     id of the answered request
rr_rsp_error           in         1      the read failed
rr_rsp_addr            in         64     address of the read buffer
rr_rel_valid           out        1      buffer release valid
rr_rel_ready           in         1      buffer release ready
rr_rel_addr            out        64     address of the released buffer
irq                    out        1      interrupt, active high, level
=====================  =========  =====  ===============================================
