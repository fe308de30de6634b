`verilator_config

// Every unit gets the whole action of a pass and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_data.sv" -match "*'act'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_vb.sv" -match "*'act'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_tracker.sv" -match "*'act'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_snoop.sv" -match "*'act'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_mem.sv" -match "*'act'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_vpoison.sv" -match "*'act'*"

// Configuration answers are ORed, so their error bits are never set and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_regs.sv" -match "*cfg_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_regs.sv" -match "*own_rsp_q*"

// Admission reads the class, source and retry fields of a request only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_retry.sv" -match "*req_flit*"
// Pushes follow RetryAcks and grants, which the queue depth bounds by the requester count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_retry.sv" -match "*queue_ready*"

// The decision uses the line, opcode and requester of an entry, not its TxnID or QoS.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_decide.sv" -match "*'req'*"
// Snoop answers are classified by their state bits, PassDirty comes with data only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_snoop.sv" -match "*rsp_resp*"

// Hit reads reserve their queue place at L+4, so the queue's ready is never
// needed, and its head is valid by the queue's own flag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_pipe_out.sv" -match "*hit_fifo_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hn/lse_hn_pipe_out.sv" -match "*hit_head*"

// Array results and counts that the slice does not use are left open. The hazard
// check at issue makes data bank conflicts impossible, so the data array's busy
// flags are among them.
lint_off -rule PINCONNECTEMPTY -file "*rtl/hn/lse_hn_pipe.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/hn/lse_hn_pipe_victim.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/hn/lse_hn_pipe_excl.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/hn/lse_hn_channels.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/hn/lse_hn_tracker.sv"
// Credits bound the ingress queues, so their ready and count are not read.
lint_off -rule PINCONNECTEMPTY -file "*rtl/hn/lse_hn_in_queue.sv"

// The slice keeps the package's names for its sizes, which a harness overrides.
lint_off -rule VARHIDDEN -file "*rtl/hn/lse_hn_slice.sv" -match "*TrackerEntries*"
lint_off -rule VARHIDDEN -file "*rtl/hn/lse_hn_*.sv" -match "*SfSets*"
lint_off -rule VARHIDDEN -file "*rtl/hn/lse_hn_*.sv" -match "*ScWays*"
lint_off -rule VARHIDDEN -file "*rtl/hn/lse_hn_*.sv" -match "*SfWays*"
lint_off -rule VARHIDDEN -file "*rtl/hn/lse_hn_*.sv" -match "*VbEntries*"
