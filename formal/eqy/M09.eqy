# M09, scheduler grant: split_port is read only under split_start, and the
# branch that sets split_start also sets split_port.

[gold]
read_slang --top lsc_sched_grant --allow-toplevel-iface-ports -f gold.f
prep -top lsc_sched_grant

[gate]
read_slang --top lsc_sched_grant --allow-toplevel-iface-ports -f gate.f
prep -top lsc_sched_grant

[strategy sat]
use sat
depth 5
