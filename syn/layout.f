-f rtl/eul.f
// layout tops
syn/eul_lnk_layout.sv
