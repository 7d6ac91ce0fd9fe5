// Two-modem testbench with a netlist modem

// Modem A is the synthesized netlist, with its top renamed so that it can sit
// beside the RTL of modem B. With MG_TOP_NETLIST_B modem B is a netlist too.
config tb_mg_top_netlist;
  design tb_mg_top;
  instance tb_mg_top.g_modem[0].u_modem use mg_modem_gate;
`ifdef MG_TOP_NETLIST_B
  instance tb_mg_top.g_modem[1].u_modem use mg_modem_gate;
`endif
endconfig
