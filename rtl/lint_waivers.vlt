`verilator_config

// the package holds the whole register map and record layout for software and tests, not every
// constant has a reader in the logic
lint_off -rule UNUSEDPARAM -file "*rtl/dpq_pkg.sv"

// bank and row maps take whole slot and address words so that every caller passes the same types
lint_off -rule UNUSEDSIGNAL -file "*rtl/dpq_pkg.sv" -match "*function variable*"

// queue and abort are the specification's names; Verilator renames C++ words in its own output
lint_off -rule SYMRSVDWORD -file "*" -match "*'queue'*"
lint_off -rule SYMRSVDWORD -file "*" -match "*'abort'*"

// record addresses are 16-byte aligned, so the write engine ignores their low bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/dpq_rec_if.sv" -match "*'addr'[3:0]*"

// queue numbers are five bits wide in every build, builds with fewer queues leave the top bits unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/dpq_rec_if.sv" -match "*'queue'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dpq_cpl_if.sv" -match "*'halt_queue'*"

// the sequencer counts done pulses per unit and knows their context from its own issue order
lint_off -rule UNUSEDSIGNAL -file "*rtl/dpq_cmd_if.sv" -match "*'done_ctx'*"

// the scheduler takes the completion index as the halt index, which equals the failed record's index
// the completion unit reports; the checkers compare the two
lint_off -rule UNUSEDSIGNAL -file "*rtl/dpq_cpl_if.sv" -match "*'halt_index'*"

// the scheduler's order tree keeps its nodes in one array, each node reading two others
split_var -module "dpq_sched_order" -var "node"

// the job interface's payload and the register file's port on it share the name 'job'
lint_off -rule VARHIDDEN -file "*rtl/dpq_dsa_job_if.sv" -match "*'job'*"

// the ML-DSA package holds the whole register map, parameter-set tables and bank map for every
// unit, software and tests, so not every constant has a reader in each build
lint_off -rule UNUSEDPARAM -file "*rtl/dpq_dsa_pkg.sv"

// bank and row maps take whole slot and quad words so that every caller passes the same types
lint_off -rule UNUSEDSIGNAL -file "*rtl/dpq_dsa_pkg.sv" -match "*function variable*"
