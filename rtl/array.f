rtl/ozp_mul16.v
rtl/ozp_mul64_tree.v
rtl/ozp_mul64.v
rtl/ozp_mul64_low.v
rtl/ozp_mont_pe.v
rtl/ozp_mont_wrap_entry.v
rtl/ozp_mont_wrap.v
rtl/ozp_mont_check.v
rtl/ozp_mont_issue.v
rtl/ozp_mont_deadline.v
rtl/ozp_mont_slot.v
rtl/ozp_mont_array.v
rtl/models/fakeregfile_128x64.v
