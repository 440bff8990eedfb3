# M81: the unprocessed bottom count of the end record is written in every
# drain cycle and in every cycle that the record waits, not only in the last
# drain cycle.
#
# The correlation sequencer is read from every file of the back end and the
# common folder, so that the proof still finds it when it is split into more
# modules or files.

[gold]
read_slang -DSYNTHESIS --unroll-limit 100000 +incdir+gold/rtl/common gold/rtl/pkg/*.sv gold/rtl/common/*.sv gold/rtl/back/*.sv --top hsl_correlation_ctrl
prep -top hsl_correlation_ctrl
opt_clean

[gate]
read_slang -DSYNTHESIS --unroll-limit 100000 +incdir+gate/rtl/common gate/rtl/pkg/*.sv gate/rtl/common/*.sv gate/rtl/back/*.sv --top hsl_correlation_ctrl
prep -top hsl_correlation_ctrl
opt_clean

[strategy sat]
use sat
depth 5

# Prove the end record as one partition and the rest of the sequencer as
# another, because one partition per signal bit runs for over an hour. A
# renamed record only joins the rest.
[collect hsl_correlation_ctrl]
group /end_q.*/
group /(?!end_q).*/
