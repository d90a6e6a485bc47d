[tasks]
progress
count
linked
coarse
fine
placed
taken
holds
links
next
order
heads

[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
!python3 jtg_size.py jtg_pkg.sv NumChannels=2 ChannelBits=1 FineSlots=32 FineSlotBits=5 FineRanges=4 CoarseSlots=8 CoarseSlotBits=3 CoarseSlotCycles=8 NumProfiles=4 ProfileBits=2 CycleBits=33
read_slang -D FORMAL -I . --top jtg_sched -G FLOWS_PER_PORT=4 jtg_pkg.sv jtg_ram_1r1w.sv jtg_run_cycle.sv jtg_prefix_adder.sv jtg_sched_pkg.sv jtg_sched_links.sv jtg_sched_purge.sv jtg_sched_wheel.sv jtg_sched_queue.sv jtg_sched_hold.sv jtg_sched_order.sv jtg_sched_select.sv jtg_sched_profile.sv jtg_sched_slip.sv jtg_sched_gap.sv jtg_sched_fields.sv jtg_sched_table.sv jtg_sched_form.sv jtg_sched_run.sv jtg_sched_commit.sv jtg_sched.sv jtg_sched_list_props.sv
prep -top jtg_sched
# each task keeps its own group of properties, and the last one the rest
progress: chformal -assert -remove t:$check c:*ListChoiceNotIdle %d c:*ListHeadNotPassed %d c:*ListDropsApart %d
progress: select -assert-count 3 t:$check r:FLAVOR=assert %i
count: chformal -assert -remove t:$check c:*ListCount %d c:*ListEnabledLinked %d c:*ListIdleEmpty %d
count: select -assert-count 3 t:$check r:FLAVOR=assert %i
linked: chformal -assert -remove t:$check c:*ListLinkedHeld %d c:*ListHeldOrForming %d
linked: select -assert-count 2 t:$check r:FLAVOR=assert %i
coarse: chformal -assert -remove t:$check c:*ListCoarse* %d c:*ListMigrating %d c:*ListLandsOnce %d
coarse: select -assert-count 4 t:$check r:FLAVOR=assert %i
fine: chformal -assert -remove t:$check c:*ListFineAhead %d c:*ListScannedOnTime %d c:*ListMerge* %d
fine: select -assert-count 5 t:$check r:FLAVOR=assert %i
placed: chformal -assert -remove t:$check c:*ListPlaced* %d c:*ListMovedFromHold %d c:*ListHoldEntry %d
placed: select -assert-count 4 t:$check r:FLAVOR=assert %i
taken: chformal -assert -remove t:$check c:*ListTakenWhereHeld %d c:*ListPopIsCommit %d
taken: select -assert-count 2 t:$check r:FLAVOR=assert %i
holds: chformal -assert -remove t:$check c:*ListWheelHolds %d c:*ListLateHolds %d
holds: select -assert-count 2 t:$check r:FLAVOR=assert %i
links: chformal -assert -remove t:$check c:*ListNextToListed %d
links: select -assert-count 4 t:$check r:FLAVOR=assert %i
next: chformal -assert -remove t:$check c:*ListNextFromListed %d c:*ListNextOnce %d
next: select -assert-count 2 t:$check r:FLAVOR=assert %i
order: chformal -assert -remove t:$check c:*ListPurgeKeepsOrder %d
order: select -assert-count 1 t:$check r:FLAVOR=assert %i
heads: chformal -assert -remove c:*ListChoiceNotIdle c:*ListHeadNotPassed c:*ListDropsApart c:*ListCount c:*ListEnabledLinked c:*ListIdleEmpty c:*ListLinkedHeld c:*ListHeldOrForming c:*ListCoarse* c:*ListMigrating c:*ListLandsOnce c:*ListFineAhead c:*ListScannedOnTime c:*ListMerge* c:*ListPlaced* c:*ListMovedFromHold c:*ListHoldEntry c:*ListTakenWhereHeld c:*ListPopIsCommit c:*ListWheelHolds c:*ListLateHolds c:*ListNext* c:*ListPurgeKeepsOrder

[files]
jtg_size.py
../rtl/jtg_assert.svh
../rtl/jtg_pkg.sv
../rtl/jtg_ram_1r1w.sv
../rtl/jtg_run_cycle.sv
../rtl/jtg_prefix_adder.sv
../rtl/sched/jtg_sched_pkg.sv
../rtl/sched/jtg_sched_links.sv
../rtl/sched/jtg_sched_purge.sv
../rtl/sched/jtg_sched_wheel.sv
../rtl/sched/jtg_sched_queue.sv
../rtl/sched/jtg_sched_hold.sv
../rtl/sched/jtg_sched_order.sv
../rtl/sched/jtg_sched_select.sv
../rtl/sched/jtg_sched_profile.sv
../rtl/sched/jtg_sched_slip.sv
../rtl/sched/jtg_sched_gap.sv
../rtl/sched/jtg_sched_fields.sv
../rtl/sched/jtg_sched_table.sv
../rtl/sched/jtg_sched_form.sv
../rtl/sched/jtg_sched_run.sv
../rtl/sched/jtg_sched_commit.sv
../rtl/sched/jtg_sched.sv
jtg_props.svh
jtg_sched_list_props.sv
