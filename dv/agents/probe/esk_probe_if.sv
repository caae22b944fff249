`default_nettype none
// esk_probe_if: handshakes inside esk_aia_top that the corner-case tests align their stimulus
// to and that the race monitor samples for coverage. Read only: nothing here drives the design.
//
// Function: the testbench assigns each signal from the design's inter-unit nets by hierarchical
// reference, widened to the maximum widths of esk_pkg so that the classes use one interface
// type for every configuration:
//   notifier issue       msg_valid / msg_ready and the message's hart, file, identity, internal;
//   sent notice          sent_valid with the source whose message issued (its pending clears);
//   APLIC pending        pending_o of the APLIC (per source);
//   MSI eligibility      msi_pend of the APLIC to the notifier, ORed over the domains;
//   notifier scan read   tgt_rd_valid / tgt_rd_ready and the source read;
//   configuration writes src_cfg_wr_valid with its source, dom_cfg_wr per domain (the APLIC's
//                        notices to the notifier of a sourcecfg/target and a domaincfg write);
//   rectified levels     rect_level[NumSources:0] from the gateway to the APLIC;
//   set port 0           the ingress set stage's set_valid / set_ready and hart, file, identity;
//   CSR row port         bank_csr_valid / bank_csr_ready and hart, file, row, function;
//   row events           per bank: valid, hart, file, row, csr (a CSR row operation), rescan;
//   claim notice         claim_valid with hart and file.
// Timing: sampled at the rising edge of the fabric clock (clk_i); a handshake is an edge where
// valid and ready were both high.
interface esk_probe_if (
    input logic clk_i,  // fabric clock
    input logic rst_ni  // fabric reset as applied to the block
);

  localparam int unsigned MaxBanks = 16;

  // Notifier issue (the commit point of an APLIC message)
  logic                           msg_valid;
  logic                           msg_ready;
  logic                           msg_internal;
  logic [                    7:0] msg_hart;
  logic [                    7:0] msg_file;
  logic [                   11:0] msg_id;
  // Notifier's sent notice to the APLIC (pending clear of the issued source)
  logic                           sent_valid;
  logic [                   10:0] sent_src;
  // The APLIC's pending bits, index = source number
  logic [  esk_pkg::MaxSources:0] aplic_pending;
  // The APLIC's eligibility for an MSI (msi_pend of every domain, ORed), index = source number
  logic [  esk_pkg::MaxSources:0] msi_pend_any;
  // Notifier scan: target-array read of a source
  logic                           tgt_rd_valid;
  logic                           tgt_rd_ready;
  logic [                   10:0] tgt_rd_src;
  // Configuration-write notices of the APLIC
  logic                           src_cfg_wr_valid;
  logic [                   10:0] src_cfg_wr_src;
  logic [esk_pkg::MaxDomains-1:0] dom_cfg_wr;
  // Rectified levels, index = source number (bit 0 unused)
  logic [  esk_pkg::MaxSources:0] rect_level;
  // Set port 0 (aperture writes)
  logic                           set0_valid;
  logic                           set0_ready;
  logic [                    7:0] set0_hart;
  logic [                    7:0] set0_file;
  logic [                   11:0] set0_id;
  // Set port 1 (direct channel)
  logic                           set1_valid;
  logic [                    7:0] set1_hart;
  logic [                    7:0] set1_file;
  logic [                   11:0] set1_id;
  // CSR row port
  logic                           bank_csr_valid;
  logic                           bank_csr_ready;
  logic [                    7:0] bank_csr_hart;
  logic [                    7:0] bank_csr_file;
  logic [                    7:0] bank_csr_row;
  logic [                    1:0] bank_csr_func;
  // Row events of the file bank
  logic [           MaxBanks-1:0] evt_valid;
  logic [                    7:0] evt_hart         [MaxBanks];
  logic [                    7:0] evt_file         [MaxBanks];
  logic [                    7:0] evt_row          [MaxBanks];
  logic [           MaxBanks-1:0] evt_csr;
  logic [           MaxBanks-1:0] evt_rescan;
  // Claim notice of the CSR channel
  logic                           claim_valid;
  logic [                    7:0] claim_hart;
  logic [                    7:0] claim_file;

endinterface

`default_nettype wire
