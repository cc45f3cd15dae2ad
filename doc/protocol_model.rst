Protocol model
==============

The ordering between responses, token returns and release markers is the part of the block where
a wrong step order loses or duplicates a token, so we model-check it with a small Murphi model
(``model/tt_tokens.m``). ``make model`` runs it with rumur outside CI, and every configuration
must finish within five minutes.

What the model holds
--------------------

One rule is one crossing, and it runs the steps of the interface specification, section "Order
of events within a crossing", in their order: issue, response check, returns, the FIFO head, and
the decision of the slot two crossings ahead. The environment is free. Each crossing it may send
one response and up to two returns for any token and any crossing ID, which covers duplicates,
unknown tokens, late returns and reclaims. The free list, the per-token state and the response
FIFO with its markers are modelled whole. Deadtime is reduced to the run-of-four rule and the
response rule, because the other rules only add empty slots.

The model checks:

* Every token other than 0 is free or outstanding, never both, and is listed once in the free
  list.
* Every queued response or marker holds an outstanding token, and a returned token has its marker
  in the FIFO.
* An Abort or Accept is issued only for an outstanding token, and responses leave in acceptance
  order.
* Every entry leaves within ``4(k+1)`` crossings of its acceptance, ``k`` being the entries ahead
  of it.

Sizes and results
-----------------

===========================  ================  =======  ============  =======  ========
Configuration                Issuable tokens   Returns  Crossing IDs  States   Result
===========================  ================  =======  ============  =======  ========
three tokens, two returns    2                 2        2             24,328   no error
four tokens, one return      3                 1        1             58,244   no error
===========================  ================  =======  ============  =======  ========

The state counts and results are those printed by ``make model`` on commit 9bda43b.

The first configuration exercises two returns of one crossing and returns under another crossing
ID. Two real tokens are too few for three Initiates in a row, so the second configuration, with
three real tokens, is the one that reaches the response bound. A FIFO of three entries is used in
both.

What it leaves out
------------------

* The cycle-level schedule of the token state RAM is not modelled. The crossing-level step order
  it implements is. The ``tt_token`` unit tests place issues, returns, responses and releases
  of one token in one crossing and compare the outcome at the unit's ports with the unit's
  reference model, but they do not observe the RAM accesses themselves.
* The age scan and the stale FIFO are left out. A reclaim is an ordinary return of the free
  environment.
* Minimum gap and the leaky buckets are left out, as said above, and so are the history credit
  and the record queue.

Decisions the model settled
---------------------------

* A response accepted in a crossing is checked and can be issued in the next crossing. Delaying
  it by one more crossing misses the bound (counterexample on a copy of the model, see below).
* A return is ordered behind a response accepted in the same crossing, and its token is freed at
  once only when the FIFO holds no entry at all.
* At most one FIFO head entry, marker or response, is taken per crossing.

Counterexamples on weakened copies
----------------------------------

To show that the checks can fail, ``make model-faults`` runs three weakened copies of the model.
They are deliberate test bugs. Each is a text substitution on a copy of ``model/tt_tokens.m`` in
the build folder, never on the model itself, and the copy is checked at one configuration of the
table above. A copy counts as caught only when the verifier reports the expected invariant or
assertion failure within ``MODEL_TIMEOUT`` (300 s). A copy that finds no error, reports another
failure, cannot be built or runs out of time fails the target, and so does a substitution whose
text is not found exactly once in the model.

==============================================  ==================================================  =========================
Weakening                                       Change on the copy                                  Configuration
==============================================  ==================================================  =========================
a valid return frees its token at once          ``take_return`` calls ``push_free(t)`` and never    three tokens, two returns
                                                appends a marker
no response rule in deadtime                    the conjunct                                        four tokens, one return
                                                ``!(responses_waiting() & recent[1] & recent[2])``
                                                is removed from the decision of slot q+2
a response issued one crossing after its check  the head response is issued only when               four tokens, one return
                                                ``fifo[0].age > 2``
==============================================  ==================================================  =========================

A response has age 2 in the crossing of its check and every older entry has at least 3, so the
guard of the third copy holds back only a response that reached an empty FIFO in that crossing.
The verifier of a copy runs on one thread, which keeps the search order and the trace the same
from run to run. The trace is written next to the copy in the build folder.

The results below are those printed by ``make model-faults`` on commit 9bda43b. Depth is the number
of crossings from reset in the counterexample, and states are those explored before the failure. The
last column names the top-level test that places the same case in the design.

==============================================  ==============================================  =====  ======  ============================================
Weakening                                       Failed check                                    Depth  States  Top-level test
==============================================  ==============================================  =====  ======  ============================================
a valid return frees its token at once          invariant "every queued entry holds its token"  2      10      ``tokens``, response and return of one token
                                                                                                               in one crossing
no response rule in deadtime                    assertion "response bound missed"               5      1,585   ``resp_bound``
a response issued one crossing after its check  assertion "response bound missed"               6      2,026   ``corner``, response accepted with an empty
                                                                                                               FIFO
==============================================  ==============================================  =====  ======  ============================================
