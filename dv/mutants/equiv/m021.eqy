# The report queue, its count and the wrapper's count of queued reports are left out of the
# match, so that both copies of the queue fall in the partitions of the head. The products and
# the prefetch strobe stay matched.
[gold]
read_slang -D SYNTHESIS --top ptg_book_report_equiv -F gold/dv/mutants/equiv/book_report.f
prep -flatten -top ptg_book_report_equiv
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top ptg_book_report_equiv -F gate/dv/mutants/equiv/book_report.f
prep -flatten -top ptg_book_report_equiv
memory_map
opt_clean

[match *]
gold-nomatch /started|reset_n|.*\.rst_n|queued|(push|pop)_ready|head_raw|same_raw/
gold-nomatch /u_report\.(queue.*|same.*|snooped.*|head_state|head_same|push|pop)/

[collect *]
nojoin head_state
join *

[strategy pdr]
use sby
engine abc pdr
