rtl/models/fakeram7_2048x39.v
rtl/ozp_ram_sp.v
rtl/ozp_ram_2p.v
rtl/ozp_secded_enc.v
rtl/ozp_secded_dec.v
rtl/ozp_opstore_bank.v
rtl/ozp_opstore.v
