Lindsborg lockstep comparator design
====================================

The block is built from five units under ``lb_lockstep``, with
``lb_lockstep_top`` as the reference integration. Everything is on ``clk`` and
``rst_n``, except the checker core's reset, which is a delayed copy of the main
core's. The Lindsborg lockstep comparator interface specification gives every
cycle that is seen at the ports, and this document explains how the units
produce it.

.. code-block:: text

      main_req, main_side                       chk_req, chk_side
             |                                         |
     +-------v-----------------------------------------v-------+
     | lb_lockstep_cmp                                         |
     |  input register --> lb_lockstep_delay (N)    flip --> XOR --> input register
     |            \                                      /     |
     |             +------- grouped XOR compare --------+      |
     |                    registered group flags --> err, err_n|
     +-----+------------------------+----------------+---------+
           | flags                  | checker word   |
     +-----v-------+         +------v----------------v--+        sys_req, sys_side
     | lb_lockstep |-------->| lb_lockstep_queue        |-------------->
     | _ctrl       | allow,  |  credit ready, FIFO with |<-- sys_rsp.ready
     |  reset, self| held    |  parity and pointers,    |
     |  test, state|<--------|  release and side regs,  |
     +--^----+-----+ errors  |  open and awaited counts |
        |    |               +--------------------------+
        |    | main_rst_n --> lb_lockstep_delay (N) --> chk_rst_n
     +--+----v-----+
     | lb_lockstep |<-- APB       sys_rsp --> response register --> main_rsp
     | _regs       |                                 \--> lb_lockstep_delay (N) --> chk_rsp
     +-------------+

Pipeline
--------

The main core's word (``{main_side, main_req}``) is registered at the input of
``lb_lockstep_cmp`` (stage 0) and passes an ``lb_lockstep_delay`` of N stages,
so the main compare word of cycle x is the main core's word of cycle
x − N − 1. The checker's word is XORed with the flip vector from
``lb_lockstep_ctrl`` and registered, so the checker compare word of cycle x is
the checker's word of cycle x − 1. The two are XORed bit by bit (``diff``), each
group is ORed and the group flags are registered (``flags_q``). An accept bit
(``main_req.valid`` and ``ready``) travels beside the main word through the
same stages but is not compared. A registered copy of the checker compare word
is kept for one more cycle, so ``lb_lockstep_queue`` sees in one cycle the
flags, the accept bit and the checker's word of the same compare.

Units and ports
---------------

lb_lockstep_delay
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``data_t``
     - type
     - the word carried
   * - ``DEPTH``
     - parameter
     - number of stages, at least 1
   * - ``RESET_VALUE``
     - parameter
     - the value of every stage in reset
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous reset
   * - ``data_in``
     - in
     - the word
   * - ``data_out``
     - out
     - the word of ``DEPTH`` cycles earlier, from the last stage

The stages are ``stage_q[0]`` (loaded from ``data_in``) to
``stage_q[DEPTH-1]``. Three instances are used: the main compare word
(``u_cmp.u_main_delay``), the checker's inputs (``u_chk_rsp_delay``) and the
checker's reset (``u_ctrl.u_chk_rst_delay``, reset value 0).

lb_lockstep_cmp
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``WIDTH``, ``DELAY``, ``GROUP_BITS``
     - parameter
     - W, N and ``group_bits``. G = ceil(W / ``GROUP_BITS``).
   * - ``main_word``, ``chk_word``
     - in
     - the two cores' words of this cycle (W bits each)
   * - ``main_accept``
     - in
     - a main request is accepted in this cycle
   * - ``flip``
     - in
     - W bits, at most one set, XORed into the checker's word ahead of its
       input register
   * - ``armed``
     - in
     - flags of this cycle are mismatches
   * - ``fault``
     - in
     - an error other than a mismatch is seen in this cycle (queue error,
       self-test failure)
   * - ``clear``
     - in
     - clear the error pair at the end of this cycle (self-test start)
   * - ``flags``
     - out
     - G registered group flags
   * - ``accept_cmp``
     - out
     - the accept bit of the compare that set ``flags``
   * - ``word_cmp``
     - out
     - the checker compare word of the compare that set ``flags`` (a register)
   * - ``err``, ``err_n``
     - out
     - the error pair, two flops

Internal names used by tests: ``main_in_q`` (stage 0), ``u_main_delay``,
``chk_word_q`` (checker compare register), ``diff`` (the W XOR outputs) and
``flags_q``.

lb_lockstep_queue
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``req_t``, ``side_t``
     - type
     - the request channel and side-band structs
   * - ``DEPTH``, ``MAX_OUTSTANDING``
     - parameter
     - Q and ``max_outstanding``
   * - ``allow``
     - in
     - from ``lb_lockstep_ctrl``: ``ready`` may be high in the next cycle
       (``main_rst_n`` high and not contained in the next cycle)
   * - ``held``
     - in
     - ``main_rst_n`` is low in this cycle (the value of its flop)
   * - ``main_valid``
     - in
     - ``main_req.valid``
   * - ``ready``
     - out
     - registered ``ready`` to the main core
   * - ``push_valid``
     - in
     - ``accept_cmp``: a request reaches its compare
   * - ``push_ok``
     - in
     - no flag is set and the block is not contained in this cycle
   * - ``push_req``, ``push_side``
     - in
     - the checker's request and side-band words of that compare
   * - ``sys_req``, ``sys_side``
     - out
     - from the release register (``valid`` gated by its parity check) and
       the side-band register
   * - ``sys_ready``
     - in
     - ``sys_rsp.ready``, the system's ready for ``sys_req``
   * - ``rsp_valid``
     - in
     - ``rvalid`` of the response register
   * - ``rsp_deliver``
     - out
     - the response in the response register goes to the cores
   * - ``queue_error``
     - out
     - a queue, release or side-band error is seen in this cycle
   * - ``protocol_error``
     - out
     - a response arrived with none awaited, in this cycle

``lb_lockstep_queue`` flushes itself on its own queue error, and drops every
push while ``push_ok`` is low. Internal names used by tests: ``entry_q`` (the Q
stored entries), ``write_addr`` and ``read_addr`` (the storage indices decoded
from the pointers), ``release_q`` and ``side_q``.

lb_lockstep_ctrl
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``WIDTH``, ``DELAY``, ``GROUP_BITS``
     - parameter
     - W, N and ``group_bits``
   * - ``core_reset_req``
     - in
     - asynchronous, synchronized inside by ``lb_sync``
   * - ``main_rst_n``, ``chk_rst_n``
     - out
     - core resets, ``main_rst_n`` from a flop and ``chk_rst_n`` from
       ``u_chk_rst_delay``
   * - ``flags``
     - in
     - registered group flags
   * - ``queue_error``, ``protocol_error``
     - in
     - from ``lb_lockstep_queue``
   * - ``flip``
     - out
     - to ``lb_lockstep_cmp``, from the walk or an injection
   * - ``armed``, ``fault``, ``clear``
     - out
     - to ``lb_lockstep_cmp``
   * - ``allow``, ``held``, ``push_ok``
     - out
     - to ``lb_lockstep_queue``
   * - ``inject``, ``inject_bit``
     - in
     - from ``lb_lockstep_regs``: a taken INJECT write in this cycle
   * - ``inject_ok``
     - out
     - an INJECT write would be taken in this cycle (RUNNING and not
       contained)
   * - ``clear_status``
     - in
     - the four sticky bits to clear at the end of this cycle, from a STATUS
       write
   * - ``status``
     - out
     - ``lb_lockstep_status_t``: sticky bits, live bits, self-test result,
       syndrome and count

lb_lockstep_regs
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - port or parameter
     - direction
     - meaning
   * - ``CFG``, ``WIDTH``
     - parameter
     - the configuration and W, for CONFIG and SIZE
   * - ``apb_req``, ``apb_rsp``
     - in, out
     - APB4 slave
   * - ``status``
     - in
     - from ``lb_lockstep_ctrl``
   * - ``inject_ok``
     - in
     - from ``lb_lockstep_ctrl``
   * - ``inject``, ``inject_bit``
     - out
     - a taken INJECT write
   * - ``clear_status``
     - out
     - the sticky bits written with 1 in a STATUS write

lb_lockstep
~~~~~~~~~~~

The block holds the response register (``rsp_q``) and the checker's input
delay line (``u_chk_rsp_delay``), checks every limit of ``CFG`` and the
widths at elaboration, and instantiates ``u_cmp``, ``u_queue``, ``u_ctrl`` and
``u_regs``. ``lb_lockstep_top`` instantiates it as ``u_lockstep``.
