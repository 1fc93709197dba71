[gold]
read_slang fit_class_loop.sv -G MUTATED=0
prep -top fit_class_loop

[gate]
read_slang fit_class_loop.sv -G MUTATED=1
prep -top fit_class_loop

[strategy sat]
use sat
depth 1
