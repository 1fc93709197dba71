[gold]
read_slang sched_answer_error.sv -G MUTATED=0
prep -top sched_answer_error

[gate]
read_slang sched_answer_error.sv -G MUTATED=1
prep -top sched_answer_error

[match *]
gold-nomatch *err_q*
gold-nomatch *ack_q*

[strategy sat]
use sat
depth 4
