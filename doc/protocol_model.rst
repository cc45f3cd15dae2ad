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

The state counts and results are those printed by ``make model`` on commit d1f7392. The model
and the configurations that ``make model`` runs have not changed since they were added.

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

To show that the checks can fail, three deliberately weakened copies of the model were run once
(they are deliberate test bugs, applied to copies and never to ``model/tt_tokens.m``). Each gave a
counterexample that a top-level test now covers. The copies are not kept in the repository and
``make model`` does not run them, so these results cannot be repeated from it.

===============================================  ====================================  =====================
Weakening                                        Counterexample                        Test
===============================================  ====================================  =====================
a valid return frees its token at once           queued response holds a free token    ``tokens`` (R1 case)
no response rule in deadtime                     response bound missed                 ``resp_bound``
a response issued one crossing after its check   response bound missed                 ``corner`` (S3 case)
===============================================  ====================================  =====================
