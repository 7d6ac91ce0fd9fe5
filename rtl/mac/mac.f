rtl/mac/mg_mac_pkg.sv
rtl/mac/mg_mac_words.sv
rtl/mac/mg_mac_ladder.sv
rtl/mac/mg_mac_queue.sv
rtl/mac/mg_mac_track.sv
rtl/mac/mg_mac.sv
