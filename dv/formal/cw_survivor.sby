# Complete proof by k-induction of the survivor hand-out at traceback depth 16 in the 4-state modes, with
# one RAM word kept and open clock gates, run from the repository root. Checked together, the induction
# step does not finish, so every task keeps one group of assertions and turns all the others into
# assumptions on the cycle before. The skip keeps sby from moving those assumptions back onto the
# checked cycle, which would make the argument circular. Every assertion of the harness must be named in
# exactly one task, or it is only ever assumed.
[tasks]
model prove default
open prove default
closed prove default
traceback prove default
write prove default
chosen_write prove default
chosen_data prove default
window prove default
order_behind prove default
order_block prove default
handing_flags prove default
queue_count prove default
queue_next prove default
queue_newer prove default
queue_order0 prove default
queue_order1 prove default
queue_mode prove default
queue_locked prove default
queue_chosen prove default
queue_chosen_word prove default
chosen_ahead prove default
chosen_handed_pushed prove default
chosen_pushed_once prove default
chosen_waiting prove default
chosen_trellis prove default
chosen_decided prove default
chosen_in_closed prove default
chosen_in_open prove default
chosen_closed_origin prove default
chosen_open_origin prove default
counts_descend_in_block prove default
block_follows_path prove default
block_starts_near_oldest prove default
block_ends_at_oldest prove default
handed_mode prove default
handed_once prove default
handed_own_field prove default
handed_locked prove default
handed_trellis_first prove default
other_not_locked prove default
flag_held0 prove default
flag_held1 prove default
flag_held2 prove default
flag_held3 prove default
cover default

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
# bitwuzla closes the same induction steps in about a third of the CPU time of yices
smtbmc bitwuzla

[script]
read_slang --top cw_survivor_formal cw_pkg.sv cw_trellis_pkg.sv cw_formal_clock_gate.sv cw_formal_sram_1p.sv cw_survivor.sv cw_survivor_formal.sv
hierarchy -top cw_survivor_formal
cutpoint w:*free_address w:*free_data
prep -top cw_survivor_formal
flatten
memory_map
opt -fast
model: select -set keep c:ModelFlags c:ModelConfigured c:ModelMode c:ModelDepth c:ModelBase c:ModelWritten c:FlushWaits
open: select -set keep c:OpenCounts c:OpenModel c:OpenReleased c:OpenOrigin c:OpenIdle
closed: select -set keep c:ClosedCounts c:ClosedReleased c:ClosedNext c:ClosedOrigin
traceback: select -set keep c:BlockPosition c:BlockFirst c:FinalPosition c:FinalFirst c:IdleNoRead c:ReadNumber c:WordNumber c:StateShape
write: select -set keep c:WriteWord
chosen_write: select -set keep c:ChosenClosedWrite c:ChosenOpenWrite c:ChosenStored c:ChosenClosedWritten c:ChosenOpenWritten c:ChosenRead
chosen_data: select -set keep c:g_deciding*ChosenDeciding c:ChosenStaged c:ChosenStoredWord c:ChosenReadWord c:ChosenFetched
window: select -set keep c:Window
order_behind: select -set keep c:OrderBehind
order_block: select -set keep c:OrderBlock
handing_flags: select -set keep c:HandingFlags
queue_count: select -set keep c:QueueCount
queue_next: select -set keep c:QueueNext
queue_newer: select -set keep c:QueueNewer
queue_order0: select -set keep c:g_queue?0?.QueueOrder
queue_order1: select -set keep c:g_queue?1?.QueueOrder
queue_mode: select -set keep c:g_queue*QueueMode
queue_locked: select -set keep c:g_queue*QueueLocked
queue_chosen: select -set keep c:g_queue*QueueChosen
queue_chosen_word: select -set keep c:g_queue*QueueChosenWord
chosen_ahead: select -set keep c:ChosenAhead
chosen_handed_pushed: select -set keep c:ChosenHandedPushed
chosen_pushed_once: select -set keep c:ChosenPushedOnce
chosen_waiting: select -set keep c:ChosenWaiting
chosen_trellis: select -set keep c:ChosenTrellis
chosen_decided: select -set keep c:ChosenDecided
chosen_in_closed: select -set keep c:ChosenInClosed
chosen_in_open: select -set keep c:ChosenInOpen
chosen_closed_origin: select -set keep c:ChosenClosedOrigin
chosen_open_origin: select -set keep c:ChosenOpenOrigin
counts_descend_in_block: select -set keep c:CountsDescendInBlock
block_follows_path: select -set keep c:BlockFollowsPath
block_starts_near_oldest: select -set keep c:BlockStartsNearOldest
block_ends_at_oldest: select -set keep c:BlockEndsAtOldest
handed_mode: select -set keep c:HandedMode
handed_once: select -set keep c:HandedOnce
handed_own_field: select -set keep c:HandedOwnField
handed_locked: select -set keep c:HandedLocked
handed_trellis_first: select -set keep c:HandedTrellisFirst
other_not_locked: select -set keep c:OtherNotLocked
flag_held0: select -set keep c:g_flag?0?.FlagHeld c:g_flag?1?.FlagHeld c:g_flag?2?.FlagHeld c:g_flag?3?.FlagHeld c:g_flag?4?.FlagHeld c:g_flag?5?.FlagHeld c:g_flag?6?.FlagHeld c:g_flag?7?.FlagHeld c:g_flag?8?.FlagHeld c:g_flag?9?.FlagHeld c:g_flag?10?.FlagHeld c:g_flag?11?.FlagHeld c:g_flag?12?.FlagHeld c:g_flag?13?.FlagHeld c:g_flag?14?.FlagHeld c:g_flag?15?.FlagHeld
flag_held1: select -set keep c:g_flag?16?.FlagHeld c:g_flag?17?.FlagHeld c:g_flag?18?.FlagHeld c:g_flag?19?.FlagHeld c:g_flag?20?.FlagHeld c:g_flag?21?.FlagHeld c:g_flag?22?.FlagHeld c:g_flag?23?.FlagHeld c:g_flag?24?.FlagHeld c:g_flag?25?.FlagHeld c:g_flag?26?.FlagHeld c:g_flag?27?.FlagHeld c:g_flag?28?.FlagHeld c:g_flag?29?.FlagHeld c:g_flag?30?.FlagHeld c:g_flag?31?.FlagHeld
flag_held2: select -set keep c:g_flag?32?.FlagHeld c:g_flag?33?.FlagHeld c:g_flag?34?.FlagHeld c:g_flag?35?.FlagHeld c:g_flag?36?.FlagHeld c:g_flag?37?.FlagHeld c:g_flag?38?.FlagHeld c:g_flag?39?.FlagHeld c:g_flag?40?.FlagHeld c:g_flag?41?.FlagHeld c:g_flag?42?.FlagHeld c:g_flag?43?.FlagHeld c:g_flag?44?.FlagHeld c:g_flag?45?.FlagHeld c:g_flag?46?.FlagHeld c:g_flag?47?.FlagHeld
flag_held3: select -set keep c:g_flag?48?.FlagHeld c:g_flag?49?.FlagHeld c:g_flag?50?.FlagHeld c:g_flag?51?.FlagHeld c:g_flag?52?.FlagHeld c:g_flag?53?.FlagHeld c:g_flag?54?.FlagHeld c:g_flag?55?.FlagHeld c:g_flag?56?.FlagHeld c:g_flag?57?.FlagHeld c:g_flag?58?.FlagHeld c:g_flag?59?.FlagHeld c:g_flag?60?.FlagHeld c:g_flag?61?.FlagHeld c:g_flag?62?.FlagHeld c:g_flag?63?.FlagHeld
prove: select -assert-any @keep
prove: chformal -assert -delay 1 c:* @keep %d
prove: chformal -assert -skip 1 c:* @keep %d
prove: chformal -assert -assert2assume c:* @keep %d

[files]
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_survivor.sv
dv/formal/cw_formal_clock_gate.sv
dv/formal/cw_formal_sram_1p.sv
dv/formal/cw_survivor_formal.sv
