Random repair maps
==================

We measure the repair analyzer on random repair maps. A map is one memory of
a group, the repair it already carries from an earlier pass and a set of
stuck-at defects in its physical array (rows, spare rows, IO bits and
replacement columns). The fail log of a map is what March C- with a solid
background reports for that memory with the old repair loaded, in the address
order of the memory's step, so the engine sees exactly the records that the
group would give it. The generator is ``generate_maps`` in
``dv/tests/fr_bira_maps.py``, and the same module holds the exhaustive
allocator and the repair checks.

Each group gets its own 2,000 maps for each build, drawn from seed 7919 (the
stream of group ``g`` is seeded with ``16 x 7919 + 2g + 1`` in the default
build and ``16 x 7919 + 2g`` without row repair). The generator's tables were
tuned on the class shares below alone, before any agreement figure was
measured, and are frozen.

Memories
--------

Every map picks one memory of its group with equal probability, so every
memory of the default memory list is measured, each in its own group.

.. list-table::
   :header-rows: 1

   * - Group
     - Memories (rows x columns x bits)
   * - 0
     - 0 (256 x 4 x 64), 1 (16 x 4 x 32)
   * - 1
     - 2 (1,024 x 8 x 32), 3 (128 x 4 x 144)
   * - 2
     - 4 (512 x 4 x 32), 5 (64 x 4 x 72)
   * - 3
     - 6 (256 x 16 x 16), 7 (32 x 4 x 8)

Old repairs
-----------

Half of the maps start from a fresh memory. The other half carry an old repair
with 0, 1 or 2 column skips (probabilities 0.40, 0.35, 0.25) on random IO bits
below ``W``, and in the default build 0, 1 or 2 spare rows in use (0.35, 0.40,
0.25), each on a random spare and a different random row. No generated old
repair has a bad bit set. The directed cases below cover the bad bits.

The defects that caused the old repair sit behind it: two cells in every
skipped column and two cells on every replaced row. They are never read, so
they check that the fail log and the engine ignore them.

Fails on the old repair come on top:

* Every spare row in use gets a fail with probability 0.30, one or two cells
  in that spare row, which the collar reports as a spare-row hit.
* Every replacement column in use (physical column ``W`` or ``W + 1``, brought
  into use by the old skips) gets a fail with probability 0.30, a run of 1 to
  3 cells down that column.

New defects
-----------

A map has 0 to 4 new defects, with probabilities 0.20, 0.32, 0.26, 0.14 and
0.08. Each defect is placed at a random logical position and lands where the
old repair maps it, so a defect on a replaced row or a shifted IO bit shows up
on the spare row or the replacement column. Every cell is stuck at a random
value.

.. list-table::
   :header-rows: 1

   * - Kind
     - Probability
     - Cells
   * - single cell
     - 0.30
     - one cell
   * - two cells in a row
     - 0.14
     - two different IO bits of one row, each at a random column address
   * - short column
     - 0.18
     - 2 or 3 neighbouring rows of one IO bit at one column address
   * - whole row
     - 0.08
     - every cell of one row
   * - whole column
     - 0.14
     - one IO bit at one column address over every row
   * - cluster
     - 0.16
     - 2 or 3 neighbouring rows by 2 or 3 neighbouring IO bits at one column
       address

Without row repair the old repairs have no row entries, so there are no
spare-row fails, and everything else is drawn the same way.

Record timing
-------------

The testbench gives the first record 1, 2 or 5 cycles after the step start.
Half of the maps send their records back to back, the others with 0, 0, 1, 2
or 5 idle cycles after each record, drawn per record. The step ends 1 or 3
cycles after the last record. Directed cases add a record in the step start
cycle and one in the step end cycle, which both count.

Exhaustive allocator
--------------------

The exhaustive allocator takes the failing cells of the fail log as (row,
physical column) pairs, mapped through the old repair's column shift. The free
spare rows are those with neither an entry nor a bad bit in the old repair, and
the free spare columns are 2 minus the old skips. It tries every set of free
columns that could matter and accepts the map when the rows left over fit the
free spare rows. A row whose spare row failed needs no special case, because it
can only be covered the same way, by a new spare row or by skipping its
columns.

Its class of a map is the first that applies:

.. list-table::
   :header-rows: 1

   * - Class
     - Rule
   * - clean
     - no fail record
   * - rows only
     - the free spare rows cover every fail
   * - columns only
     - the free spare columns cover every fail, and rows alone cannot
   * - both kinds
     - only a mix of new rows and columns covers every fail
   * - unrepairable
     - no allocation covers every fail

Every class must hold at least 10 percent of each group's maps in the default
build. Without row repair only clean, columns only and unrepairable can occur.

.. list-table:: Class shares in percent of 2,000 maps
   :header-rows: 1

   * - Build, group
     - clean
     - rows only
     - columns only
     - both kinds
     - unrepairable
   * - default, 0
     - 16.2
     - 22.8
     - 13.9
     - 16.1
     - 31.1
   * - default, 1
     - 14.7
     - 22.6
     - 13.7
     - 18.0
     - 31.1
   * - default, 2
     - 15.8
     - 23.1
     - 13.6
     - 15.7
     - 31.8
   * - default, 3
     - 16.4
     - 21.6
     - 16.2
     - 16.2
     - 29.6
   * - no row repair, 0
     - 18.4
     - 0
     - 28.1
     - 0
     - 53.5
   * - no row repair, 1
     - 20.6
     - 0
     - 28.4
     - 0
     - 51.0
   * - no row repair, 2
     - 17.7
     - 0
     - 30.7
     - 0
     - 51.6
   * - no row repair, 3
     - 16.9
     - 0
     - 30.1
     - 0
     - 52.9

In the default build 17 percent of the maps carry a spare-row hit and 11
percent a fail in a replacement column.

Directed cases
--------------

Every memory also runs a fixed set of cases, each built so that the exhaustive
allocator puts it in a stated class (the test checks that first). In the
default build they are:

* Overflow: two columns failing in two rows each and one cell in a fifth row,
  which 2 columns and 1 row repair, with the cell last, first and in the
  middle, in March C- order, with a third column added, and as three columns
  of two and of three rows.
* A second pass whose new fail hits a used spare row: with the other spare row
  free, with both in use, with three failing bits, on both spare rows in one
  column, and together with an old skip.
* A second pass whose new fail lies in a replacement column: column ``W`` after
  one old skip, column ``W + 1`` after two, and together with a spare-row hit.
* Record timing: a record in the step start cycle and one in the step end
  cycle, and back-to-back records on one row, on a row that takes a spare row
  while more records arrive, and on a column that takes a spare column.
* Spare rows marked bad in an earlier pass. Row 5 takes spare row 0, spare
  row 0 fails in the next pass and row 5 moves to spare row 1, and in the pass
  after that row 9 fails in one bit (a column), in three bits (unrepairable,
  because spare row 0 is bad) and together with row 10, and row 5 fails again
  on spare row 1. Further cases have spare row 1 bad with spare row 0 free and
  the reverse, both spare rows bad with and without their rows, and a bad spare
  row that keeps its row because a column covers its fail, with a new fail on
  that row or elsewhere.
* A full column listing for the final allocation: four rows of two columns
  each, eight columns in all, sent as one record per row and as one record
  per cell ending in the step end cycle, and three rows of two columns that
  share two, which the final allocation repairs.
* An old repair with no fail, with and without bad bits, and a step past the
  group's memories, which returns UNTESTED with the old repair.

The no-row build runs column cases instead: two columns over many rows, a row
with two and with three failing bits, three columns, old skips with a
replacement column fail and with a lower column, both skips used, the record
timing case, four rows of two columns, an old repair with no fail and the step
with no memory. Without spare rows the column rule takes a spare column as soon
as one entry is in the table, so the four rows make the memory unrepairable at
the third record and the column listing never fills.

Checks
------

On every map the RTL's status, repair and changed bit must equal the model's,
and ``br_done`` must come as one pulse at most 64 cycles after the step end.
The testbench plays each group's maps on its own engine, all four groups in
one simulation per build.
A result is optimistic when the engine calls a map repairable that the
exhaustive allocator cannot repair, or returns a repair that does not cover
every fail. A covering repair keeps the old skips, adds at most two in order,
keeps every good spare row on its row, never gives a failed spare row a new
row, sets the bad bit of every spare row that failed in this step or before
(and none in the no-row build), and leaves no failing cell on an unskipped
column of a row that is not moved to a good spare row. The same repair is also
retested: March C- runs again on the map's physical defects with the new repair
and must report no fail. No optimistic result is allowed.

The agreement figure is the share of maps on which the engine and the
exhaustive allocator agree on repairable or not. The requirement is 99
percent for each group and build, and every disagreement is printed as a miss
with its map. The model's own figure is measured on the same maps.
