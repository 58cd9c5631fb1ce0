# Response count of the snoop engine: snoops go once to the targets of an
# open job, a job is done only after every target has answered once, strays
# never count, and a done job is reported without delay. The count task is
# the proof, with responses and data beats from any node, on any TxnID and
# with any DataID, in any cycle. count_8_ids repeats it at 8 IDs and 2
# requesters, counts that fill their fields, without the traffic of the
# searches below. The other two are bounded searches without the proof's
# invariants, each letting a target send a data beat with DataID 2 or 3, or
# a response and a data beat in one cycle.
[tasks]
count
count_8_ids
any_data_id
two_answers

[options]
count: mode prove
count: depth 2
count_8_ids: mode prove
count_8_ids: depth 2
any_data_id: mode bmc
any_data_id: depth 10
two_answers: mode bmc
two_answers: depth 10
timeout 300

[engines]
smtbmc yices

[script]
plugin -i slang
count: read_slang -D SYNTHESIS -D FORMAL -D AHN_FORMAL_ANY_DATA_ID -D AHN_FORMAL_TWO_ANSWERS -D AHN_NUM_ID=3 -D AHN_NUM_RN=3 ahn_pkg.sv ahn_snoop_pkg.sv ahn_fifo.sv ahn_snoop_match.sv ahn_snoop_fold.sv ahn_snoop_done.sv ahn_snoop_issue.sv ahn_snoop.sv ahn_snoop_formal.sv --top ahn_snoop_formal
count_8_ids: read_slang -D SYNTHESIS -D FORMAL -D AHN_NUM_ID=8 -D AHN_NUM_RN=2 ahn_pkg.sv ahn_snoop_pkg.sv ahn_fifo.sv ahn_snoop_match.sv ahn_snoop_fold.sv ahn_snoop_done.sv ahn_snoop_issue.sv ahn_snoop.sv ahn_snoop_formal.sv --top ahn_snoop_formal
any_data_id: read_slang -D SYNTHESIS -D FORMAL -D AHN_NUM_ID=3 -D AHN_NUM_RN=3 -D AHN_FORMAL_SEARCH -D AHN_FORMAL_ANY_DATA_ID ahn_pkg.sv ahn_snoop_pkg.sv ahn_fifo.sv ahn_snoop_match.sv ahn_snoop_fold.sv ahn_snoop_done.sv ahn_snoop_issue.sv ahn_snoop.sv ahn_snoop_formal.sv --top ahn_snoop_formal
two_answers: read_slang -D SYNTHESIS -D FORMAL -D AHN_NUM_ID=3 -D AHN_NUM_RN=3 -D AHN_FORMAL_SEARCH -D AHN_FORMAL_TWO_ANSWERS ahn_pkg.sv ahn_snoop_pkg.sv ahn_fifo.sv ahn_snoop_match.sv ahn_snoop_fold.sv ahn_snoop_done.sv ahn_snoop_issue.sv ahn_snoop.sv ahn_snoop_formal.sv --top ahn_snoop_formal
prep -top ahn_snoop_formal

[files]
../../rtl/ahn_pkg.sv
../../rtl/ahn_snoop_pkg.sv
../../rtl/ahn_fifo.sv
../../rtl/ahn_snoop_match.sv
../../rtl/ahn_snoop_fold.sv
../../rtl/ahn_snoop_done.sv
../../rtl/ahn_snoop_issue.sv
../../rtl/ahn_snoop.sv
ahn_snoop_formal.sv
