[tasks]
records
order
drain
wait_port0_slot0
wait_port0_slot1
wait_port0_slot2
wait_port0_slot3
wait_port0_slot4
wait_port0_slot5
wait_port0_slot6
wait_port0_slot7
wait_port1_slot0
wait_port1_slot1
wait_port1_slot2
wait_port1_slot3
wait_port1_slot4
wait_port1_slot5
wait_port1_slot6
wait_port1_slot7

[options]
mode prove
depth 2
assume_early off

[engines]
smtbmc bitwuzla

# Each task proves its own properties in the induction step and takes every
# other property as given for the cycle before it, so that together the
# tasks make one induction over all of them. The assumptions keep their
# clocked timing (assume_early off), or the given properties would be
# assumed in the checked cycle as well. The ranking of each stage slot is a
# task of its own, because the solver takes far longer on several.
[script]
read_slang -D FORMAL -I . --top jtg_slowpath -G NUM_PORTS=2 -G FLOWS_PER_PORT=2 jtg_pkg.sv jtg_checker_pkg.sv jtg_fifo.sv jtg_slowpath.sv jtg_slowpath_props.sv
prep -top jtg_slowpath
memory_map
delete -port jtg_slowpath/o:*
opt -fast
async2sync
select -set records jtg_slowpath/c:*SlowSinceKnown jtg_slowpath/c:*SlowFloorFollows jtg_slowpath/c:*SlowRecordGap jtg_slowpath/c:*SlowLastRecordAge jtg_slowpath/c:*SlowWatermarkFollows jtg_slowpath/c:*SlowStagePointers jtg_slowpath/c:*SlowStagedFromPort jtg_slowpath/c:*SlowStagedInOrder jtg_slowpath/c:*SlowStagedBeforeWatermark jtg_slowpath/c:*SlowStagedBeforeQuiet
select -set order jtg_slowpath/c:*SlowCandidateAfterMove jtg_slowpath/c:*SlowMovedRecord jtg_slowpath/c:*SlowLastMove jtg_slowpath/c:*SlowLastBankMove jtg_slowpath/c:*SlowOneMove jtg_slowpath/c:*SlowMovesInOrder jtg_slowpath/c:*SlowBankInOrder jtg_slowpath/c:*SlowRightBank jtg_slowpath/c:*SlowDeliveredAge jtg_slowpath/c:*SlowMoveGaps jtg_slowpath/c:*SlowDeliveryGap jtg_slowpath/c:*SlowMovedAge jtg_slowpath/c:*SlowLastMoveAge jtg_slowpath/c:*SlowDeliveredGap jtg_slowpath/c:*SlowOneOutcome jtg_slowpath/c:*SlowMoveOutcome
records: select -set proved @records
wait_port0_slot0: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?0?.SlowStagedWait
wait_port0_slot1: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?1?.SlowStagedWait
wait_port0_slot2: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?2?.SlowStagedWait
wait_port0_slot3: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?3?.SlowStagedWait
wait_port0_slot4: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?4?.SlowStagedWait
wait_port0_slot5: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?5?.SlowStagedWait
wait_port0_slot6: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?6?.SlowStagedWait
wait_port0_slot7: select -set proved jtg_slowpath/c:*g_staged?0?.g_slot?7?.SlowStagedWait
wait_port1_slot0: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?0?.SlowStagedWait
wait_port1_slot1: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?1?.SlowStagedWait
wait_port1_slot2: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?2?.SlowStagedWait
wait_port1_slot3: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?3?.SlowStagedWait
wait_port1_slot4: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?4?.SlowStagedWait
wait_port1_slot5: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?5?.SlowStagedWait
wait_port1_slot6: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?6?.SlowStagedWait
wait_port1_slot7: select -set proved jtg_slowpath/c:*g_staged?1?.g_slot?7?.SlowStagedWait
order: select -set proved @order
drain: select -set proved jtg_slowpath/t:$assert @records @order jtg_slowpath/c:*SlowStagedWait %u %u %d
select -set given jtg_slowpath/t:$assert @proved %d
chformal -delay 1 @given
chformal -assert2assume @given
select -clear

[files]
../rtl/jtg_assert.svh
../rtl/jtg_pkg.sv
../rtl/check/jtg_checker_pkg.sv
../rtl/jtg_fifo.sv
../rtl/check/jtg_slowpath.sv
jtg_props.svh
jtg_slowpath_props.sv
