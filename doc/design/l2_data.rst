rhn_l2_data
===========

``rhn_l2_data`` holds the line data of the cluster cache. It takes one
command a cycle from P3 of ``rhn_l2_pipe``, accesses both beats of one line in
P4, and delivers the line from an output register in the cycle after P5 to
the response port, a snoop slot or the writeback buffer. It keeps no state
about lines or transactions. Which line is accessed, and whether it is
written, is the pipe's decision, and the set interlock of the pipe keeps
every other pass off the line until the access is complete.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rhn_l2_data``
     - P4 and P5 command registers, the line sources, the byte merge, the
       array port shared by P4 and the merge write, the output register of
       the three destinations.
   * - ``rhn_l2_data_array``
     - Banks of ``rhn_ram_1p`` in two beat columns, the bank decode and the
       read select.

Array
-----

A row is the pair of set and way, ``{set, way}``, so the array has
``NumSets`` × 8 rows (8,192 at full size). Beat 0 (bytes 0 to 31 of the
line) is kept in one column and beat 1 in the other. Each column is cut into
banks of 256 rows, one ``rhn_ram_1p`` of 256 × 256 bits each, which the
wrapper maps to one ``fakeram7_256x256`` macro. The top row bits choose the
bank, so the full-size array has 32 banks and 64 macros, and the smallest
(``NumSets`` = 64) has 2 banks. An access enables the macros of one bank in
both columns, and the others stay idle.

The bank of a read is registered with the read, and the read line is taken
from the macro outputs through an AND-OR select under that one-hot register
in the next cycle. The macros hold their outputs between reads.

Commands
--------

The command (``l2_data_cmd_t``) is registered at the end of P3. In P4 the
data sources are on the inputs, read by the pipe in P3 from the request
table's store RAM (``store_data_i``), the MSHR fill buffer (``fill_data_i``)
and the buffer's line RAM (``wb_data_i``).

.. list-table::
   :header-rows: 1
   :widths: 18 18 34 30

   * - Operation
     - Source
     - P4
     - P5 line
   * - ``L2DataRead``
     - none
     - Row read
     - The row
   * - ``L2DataWrite``
     - ``L2SrcStore``
     - Row written with the store line (all byte enables set)
     - The written line
   * - ``L2DataWrite``
     - ``L2SrcFill``
     - Row written with the fill line
     - The written line
   * - ``L2DataWrite``
     - ``L2SrcFillStore``
     - Row written with the store bytes over the fill line
     - The written line
   * - ``L2DataReadMerge``
     - ``L2SrcStore``
     - Row read, store data and byte enables registered
     - Store bytes over the row, written back in P5
   * - ``L2DataWbRead``
     - none
     - No access, buffer line registered
     - The buffer line
   * - ``L2DataNone``
     - none
     - No access
     - Zero

The P5 line is taken into one output register at the end of P5, with the
destination and the identifiers of the command, and the outputs are valid for
the one cycle after P5. One register serves the three destinations, because a
cycle delivers at most one line. ``rhn_l2_req`` drives the response port from
it, which keeps the response at the port one cycle after P5.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Destination
     - Output
     - Contents
   * - ``L2DstResponse``
     - ``result_o``
     - ``slot`` of the command as the ID, ``error``, the P5 line.
   * - ``L2DstSnoop``
     - ``snoop_data_o``
     - ``snoop_slot`` of the command, the P5 line.
   * - ``L2DstWb``
     - ``victim_o``
     - ``wb`` of the command, the P5 line.
   * - ``L2DstNone``
     - none
     - Nothing is delivered.

A command with ``error`` set writes nothing, neither in P4 nor as a merge
write, and is still delivered to its destination with ``error``. An error
completion sent as ``L2DataNone`` gives a response with a zero line.

Read-merge-write
----------------

A partial store hit, and the fill of a MakeReadUnique answered by Comp whose
store is partial, are sent as ``L2DataReadMerge``. The row is read in P4 with
the store data and byte enables registered beside it. In P5 the store bytes
are placed over the read line, and the merged line is both delivered and
written back to the same row. The merge write takes the array port in the P4
slot of the following command. The pipe admits nothing into P0 in the cycle
after a pass with ``partial`` set, so that slot is empty, and the merge write
has priority on the port if it is not. The ``MergeSlotFree`` assertion fires
when a P4 access meets a merge write.

Timing
------

Two paths end at the macro inputs in one cycle. The P4 write line leaves the
store and fill register-file outputs, passes the 2:1 byte merge and fans out
to the write data of all 64 macros. The merge write leaves the data macro
outputs, passes the 32-way AND-OR select, the 2:1 byte merge and the same
fan-out. Neither path holds a compare or an adder, and neither has been
through synthesis yet. The same select and merge end at the output register,
which is placed beside the array, so no path runs from the macro outputs into
another unit. The merge write is not registered, because it takes the P4
slot of the pass right behind the partial store.

Checks
------

The unit asserts that every command is known, that its set is below
``NumSets``, that a merge write never meets a P4 access, that a store written
without a merge has every byte enable set, that a read-merge takes its bytes
from the store, that a victim line and a snoop line come
from the array or the buffer as listed above, that the data sources are known
in the P4 cycle that uses them, and that at most one destination is valid in a
cycle. No test of the unit is in the repository yet. Like every cache unit other
than ``rhn_l2_pipe``, it is to be tested in the cache testbench.
