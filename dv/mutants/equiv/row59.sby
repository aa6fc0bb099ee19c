# ============================================================================
# row59.sby : tasks and engines of the row 59 proof
# ============================================================================
# run.sh writes the script and files sections after these, because they
# list every RTL file.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices
