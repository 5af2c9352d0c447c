# Planted faults

The rows of `mutants.tsv` are deliberate test bugs: one-line faults that `draw.py` planted on RTL lines drawn with `shuf` from a fixed random source, each with an operator from a fixed list. They are never applied to the product. `run.py` copies the RTL, applies one row to the copy and runs that row's test against it, and the row passes only when the test fails. A build error is no kill. Rows leave the table only when they no longer build or their line is gone, and later draws only add rows (`draw.py --add`). When the RTL moves, `draw.py --repoint` moves each row to the line where its text now stands and removes the rows whose text is gone, and `draw.py --add --since REV --count N` draws N rows from the RTL lines added or changed since a git revision.

`make mutants` runs every row. `waivers.tsv`, when present, names at most two surviving rows with the reason each is equivalent.
