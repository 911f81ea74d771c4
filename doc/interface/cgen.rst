Code generator
==============

lmk_cgen returns 16 consecutive code bits of any GPS C/A code or of the GLONASS code, starting from any chip.
It serves the twelve correlator engines (ports 0 to 11) and the search array (port 12), and takes one request per cycle.
The registers are jumped to the requested chip with constant GF(2) matrix powers, so the cost does not depend on the chip.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - clk_i, rst_ni
     - in
     - logic
     - clock, asynchronous active-low reset
   * - req_i
     - in
     - cgen_req_t [CGEN_REQ-1:0]
     - one request per requester, valid held with a stable payload until granted
   * - gnt_o
     - out
     - logic [CGEN_REQ-1:0]
     - the request of this port is taken in this cycle
   * - rsp_o
     - out
     - cgen_rsp_t [CGEN_REQ-1:0]
     - window, valid for one cycle on the port of the request

Codes
-----

Both systems use Fibonacci shift registers that start with every stage at 1.
Chip 0 is the output of the starting state, and each later chip follows one shift.

* GPS: G1 has the feedback 1 + x^3 + x^10 and its output is stage 10. G2 has the feedback 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10, and its output for a PRN is the sum of the two stages of the phase-selector table of the GPS interface specification (PRN 1 uses stages 2 and 6, PRN 37 uses 4 and 10). The code bit is the sum of the two outputs. The length is 1,023.
* GLONASS: 1 + x^5 + x^9 with the output taken from stage 7. The length is 511. The PRN field is ignored.

Window
------

Bit i of rsp_o[p].chips is the code bit of chip (chip + i) modulo the code length, for i from 0 to 15.
A code bit of 0 counts +1 in correlation and a bit of 1 counts -1.
The chips field is zero on ports whose valid is low.

Requests outside the code
-------------------------

* A chip at or above the code length (1,023 for GPS, 511 to 1,023 for GLONASS) gives the window of chip modulo the code length, because the registers are periodic.
* A GPS PRN outside 1 to 37 gives a window of zeros. It is answered with the normal latency.

Timing and arbitration
----------------------

The grant is registered.
In each cycle the arbiter decides the grant of the next cycle among the ports whose request is valid and not granted in the current cycle.
Because a request is held until its grant, the granted port still presents it, and the generator captures its payload in the cycle of the grant.
A request raised in cycle r is therefore granted in cycle r + 1 at the earliest, and one port is granted at most every other cycle.
A request granted in cycle g is answered with rsp_o valid in cycle g + 5, on the same port, for one cycle.
A new request can be granted in every cycle, and every response keeps the order of the grants.

The arbiter is round-robin.
A pointer starts at port 0 after reset.
In each cycle the lowest candidate port at or above the pointer is chosen, or the lowest candidate port if none is at or above it, and the pointer moves to the port after the chosen one (port 12 wraps to 0).
A requester that holds its request is therefore granted within 14 cycles, that is at most 13 cycles after the cycle in which its request is raised.
The grant bound and the latency of g + 5 are proved for every depth by the formal flow.

Implementation
--------------

The generator script writes the matrices of one register step raised to the powers 2^0 to 2^9 for G1, G2 and the GLONASS register, together with the matrices that give the 16 outputs of G1 and GLONASS and the 25 G2 sequence bits from which the phase selector picks.
The pipeline has five stages:

#. grant and capture of the request and of the PRN's two G2 stages
#. jump over chip bits 0 to 3
#. jump over chip bits 4 to 6
#. jump over chip bits 7 to 9
#. 16 outputs per register, the PRN's two G2 stages selected by shifts, and the sum

All three registers are jumped in parallel, and the band selects the result in the last stage.
Each port has its own response register, so the windows of the twelve engines and of the search leave from flops that can be placed beside their loads.
