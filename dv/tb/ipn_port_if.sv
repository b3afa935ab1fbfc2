// One PCIe port of ipn_top, as seen by its controller
interface ipn_port_if (
    input logic clk
);
  logic         rst_n;
  logic         glob_rst_n;

  // RX stream
  logic [511:0] rx_data;
  logic         rx_valid;
  logic         rx_ready;
  logic         rx_sop;
  logic         rx_eop;
  logic [ 63:0] rx_byte_valid;
  logic [  2:0] rx_bar_hit;
  logic         rx_poison;

  // TX stream
  logic [511:0] tx_data;
  logic         tx_valid;
  logic         tx_ready;
  logic         tx_sop;
  logic         tx_eop;
  logic [ 63:0] tx_byte_valid;
  logic         tx_poison;

  // Partner credits
  logic [ 11:0] partner_ph_limit;
  logic [ 15:0] partner_pd_limit;
  logic [ 11:0] partner_nph_limit;
  logic [ 15:0] partner_npd_limit;
  logic [ 11:0] partner_cplh_limit;
  logic [ 15:0] partner_cpld_limit;
  logic [  5:0] partner_infinite;

  // Receive releases and initial credits
  logic [  7:0] release_ph;
  logic [ 11:0] release_pd;
  logic [  7:0] release_nph;
  logic [ 11:0] release_npd;
  logic [ 11:0] init_ph;
  logic [ 15:0] init_pd;
  logic [ 11:0] init_nph;
  logic [ 15:0] init_npd;
  logic [ 11:0] init_cplh;
  logic [ 15:0] init_cpld;

  // Config shadow
  logic [  7:0] cfg_bus;
  logic [  4:0] cfg_device;
  logic [ 63:0] cfg_bar0_base;
  logic [ 63:0] cfg_bar2_base;
  logic [ 63:0] cfg_bar4_base;
  logic [  2:0] cfg_mps;
  logic [  2:0] cfg_mrrs;
  logic         cfg_bus_master_en;
  logic         cfg_msix_en;
  logic         cfg_msix_mask;
  logic         cfg_ext_tag_en;

  // Error requests
  logic         err_valid;
  logic         err_ready;
  logic [  4:0] err_type;
  logic [127:0] err_header;
endinterface
