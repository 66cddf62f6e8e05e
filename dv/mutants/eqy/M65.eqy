# The check flag and the test state are left unpaired, so that the proof follows them from
# reset and sees that no test is in flight while the flags differ.
[match rp_selftest]
gold-nomatch check_valid_r,u_test.*,test,test_nxt
