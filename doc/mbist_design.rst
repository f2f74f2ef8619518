Lindsborg memory BIST design
============================

The controller ``lb_mbist`` holds five units and one test bus register. The
register file ``lb_mbist_regs`` decodes APB and holds the program. The sequencer
``lb_mbist_seq`` takes starts, walks memories, passes, backgrounds and elements
and hands one element job at a time to the address generator ``lb_mbist_agen``,
which issues one operation a cycle. The sequencer owns the test bus register.
Every operation also goes to ``lb_mbist_cmp``, which delays its expected word
and tag by the read latency and compares them with the read return. Failing
reads go to the fail log and to the redundancy analysis ``lb_mbist_bira``.

::

    APB --> lb_mbist_regs --prog--> lb_mbist_seq --job--> lb_mbist_agen
                ^   |                 |    ^                 | op
                |   +--commit-------->|    |                 v
                |                     | bus register <-------+------> lb_mbist_cmp
                |                     v                                 |   |
                |               test bus ---> lb_mbist_collar (x N)     |   | fails
                |                                  |  read return ------+   v
                +------------- fail log, records --+-------------- lb_mbist_bira


Every unit takes ``CFG`` (``lb_mbist_cfg_t``) and derives the datapath width
``WIDTH = width(CFG)``. The test bus structs are declared in ``lb_mbist_top``
with that width and reach ``lb_mbist`` and the collars as the type parameters
``bus_req_t`` and ``bus_rsp_t``.

Test bus
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - meaning
   * - ``mem``
     - memory that ``own``, the operation and a record write address
   * - ``own``
     - memory ``mem`` is taken by a test
   * - ``hold``
     - every functional port is held off (POST)
   * - ``op_valid``, ``op_write``
     - a test operation and its kind
   * - ``op_spare``
     - the operation goes to the spare-row storage at spare word ``op_addr``
   * - ``op_apply``
     - the record is applied to the operation (verify pass)
   * - ``op_addr``, ``op_wdata``
     - word address and write data (``WIDTH`` bits)
   * - ``rec_write``, ``rec``
     - replace the record of memory ``mem``
   * - ``rdata`` (response)
     - registered read data of the collar
   * - ``rec`` (response)
     - the collar's record, registered

The controller registers the request once. Each collar registers it again, so
an operation on the bus register input in cycle k drives the RAM wrapper's
pins in cycle k + 2. The wrapper returns read data in cycle k + 3, the collar
registers them into its response (k + 4), and ``lb_mbist_cmp`` registers the
response of the operation's memory (k + 5) and compares in that cycle
(``READ_LAT`` = 5).

Unit ports
----------

The sequencer issues the operation of a slot by registering the agen's
operation into the bus register, and ``lb_mbist_cmp`` sees the same operation
in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - signal
     - from, to
     - meaning
   * - ``prog``
     - regs to seq, agen
     - program registers (``lb_mbist_prog_t``)
   * - ``check_err``
     - regs to seq
     - configuration check of ``prog``, combinational
   * - ``apb_start``
     - regs to seq
     - an APB START accepted in this cycle
   * - ``start_blocked``
     - seq to regs
     - busy, or a start of higher priority taken in this cycle
   * - ``apb_abort``
     - regs to seq
     - an APB ABORT written in this cycle
   * - ``clear_done``, ``clear_refused``
     - regs to seq
     - W1C writes to STATUS
   * - ``status``
     - seq to regs
     - ``lb_mbist_status_t``
   * - ``rec_commit``, ``rec_sel``, ``rec_staged``
     - regs to seq
     - a commit of the staged record to memory ``rec_sel``
   * - ``rec_read``
     - collars to regs
     - record of memory ``rec_sel`` from the bus responses
   * - ``job_valid``, ``job``, ``job_take``
     - seq to agen, agen to seq
     - the next element job (``lb_mbist_job_t``). The agen takes it in the
       cycle it issues the last operation of the current one, or when idle, so
       jobs run back to back
   * - ``flush``
     - seq to agen
     - drop the current job and issue nothing in this cycle (abort)
   * - ``op_valid``, ``op_write``, ``op_spare``, ``op_apply``, ``op_addr``, ``op_data``, ``op_tag``
     - agen to seq, cmp
     - the operation of this cycle, its data (write data or expected read
       word, zero above the pass's width) and its ``lb_mbist_tag_t``
   * - ``fail_valid``, ``fail_tag``, ``fail_vector``
     - cmp to seq, bira
     - a failing read, registered one cycle after its compare
   * - ``log_clear``
     - seq to cmp
     - clear the fail log (a start that passes the check)
   * - ``log_sel``
     - regs to cmp
     - the fail log entry shown on ``log_tag`` and ``log_vector``
   * - ``log_count``, ``log_overflow``, ``log_tag``, ``log_vector``
     - cmp to regs
     - the count, the overflow count and entry ``log_sel``
   * - ``bira_clear``, ``bira_mem``
     - seq to bira
     - start the analysis of memory ``bira_mem`` (its TAKE)
   * - ``bira_fail_seen``, ``bira_repairable``, ``bira_rec``, ``bira_bad_rows``
     - bira to seq
     - the analysis result, final no later than five cycles after the last
       fail of the raw pass reaches the bira
