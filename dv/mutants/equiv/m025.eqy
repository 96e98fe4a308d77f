# The faulty sweep_done and the control it meets on its way to init_done are left out of the
# match, so that one partition holds both copies of that control and pdr proves it whole. The
# RAM words, pointers and prefetched slots stay matched.
[gold]
read_slang -D SYNTHESIS --top ptg_free_list_equiv -F gold/dv/mutants/equiv/free_list.f
prep -flatten -top ptg_free_list_equiv
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top ptg_free_list_equiv -F gate/dv/mutants/equiv/free_list.f
prep -flatten -top ptg_free_list_equiv
memory_map
opt_clean

[match *]
gold-nomatch /started|reset_n|.*\.rst_n|(push|pop)_ready|u_free_list\.(push|pop|init_done)/
gold-nomatch /u_free_list\.(sweep_active|sweep_done|read_stage|read_now|direct|arrival|append|staged)/
gold-nomatch /u_free_list\.u_prefetch\.(count|kept|push|pop)/

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
