// Round reports between the parity unit and the link endpoints

interface lsc_link_rep_if;
  import lsc_pkg::*;

  // Reports to send, loaded into the next beat of their link
  link_report_t tx_report[NumLinks] [NumLinkTags];

  // Reports received, valid for one cycle
  link_report_t rx_report[NumLinks] [NumLinkTags];

  // HELLO received
  logic         hello    [NumLinks];

  modport parity(output tx_report, input rx_report, input hello);
  modport link(input tx_report, output rx_report, output hello);
endinterface
