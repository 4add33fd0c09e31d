# Reset pin check, run after elab.ys on the whole small build

# Find every flop and memory that a reset pin reaches through logic alone
select -set pins w:core_rst_n w:link_rst_n
select -set sinks @pins %coe* %co1 t:$*dff* t:$mem* %u %i

# Keep the four reset synchronizers and fail on any other flop
select -set synchronizers @sinks c:*u_reset.u_*_in_*_sync.meta_reg %i
select -assert-count 4 @synchronizers
select -list @sinks @synchronizers %d
select -assert-none @sinks @synchronizers %d
