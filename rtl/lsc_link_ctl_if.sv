// Link control beats between the scheduler and the link endpoints

interface lsc_link_ctl_if;
  import lsc_pkg::*;

  // Beats to send, at most one per link and tag in a cycle
  logic      tx_valid[NumLinks] [NumLinkTags];
  link_ctl_t tx_beat [NumLinks] [NumLinkTags];

  // Beats received, at most one per link in a cycle
  logic      rx_valid[NumLinks];
  link_tag_t rx_tag  [NumLinks];
  link_ctl_t rx_beat [NumLinks];

  // HELLO received
  logic      hello   [NumLinks];

  modport sched(
      output tx_valid,
      output tx_beat,
      input rx_valid,
      input rx_tag,
      input rx_beat,
      input hello
  );

  modport link(
      input tx_valid,
      input tx_beat,
      output rx_valid,
      output rx_tag,
      output rx_beat,
      output hello
  );
endinterface
