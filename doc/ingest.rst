Ingest
======

Ingest (``lmj_ingest``) takes the sensor stream, checks every line against
the job's band count, repairs line faults by fill or by discarding, replaces
the samples of bad detector elements, subtracts 8192 from every sample and
hands complete stripes to the level-1 spectral stage. It also starts each
stripe: it takes a record slot and a coefficient stripe buffer from control
and writes the stripe's record.

The unit has four parts. The line check (``lmj_ingest_check``) follows the
sensor beat by beat and writes entries into a 16,384-entry input FIFO
(``lmj_fifo_sram``). The line assembly (``lmj_ingest_assembly``) reads the
FIFO, expands fill, emits one beat per clock and handles stripe starts, drops
and events. Because fill is expanded behind the FIFO, new input queues while
a line is being completed. The bad-pixel stage (``lmj_ingest_replace``)
takes the assembly's 14-bit samples, replaces those of bad elements from
their neighbours and applies the level shift. It reads the bad-pixel map
from a RAM of its own (``lmj_ingest_map``), which the registers also reach.
``lmj_ingest_pkg`` holds the entry type and the assembled beat type shared by
the parts.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - Cfg, axis_req_t, axis_rsp_t, map_req_t, map_rsp_t
     - parameter
     - configuration, the sensor stream types and the map access types
   * - clk_i, rst_ni
     - in
     - clock, active-low asynchronous reset
   * - sensor_req_i, sensor_rsp_o
     - in, out
     - AXI4-Stream slave, tready low in reset and in the clock after it
   * - job_start_i
     - in
     - pulse when control accepts START
   * - job_rec_i
     - in
     - record template of the job (job, bands, filter, mode, budget,
       quality plane, cube cap, the LPDDR layout and ``badpix``), read at
       job_start_i
   * - job_stripes_i
     - in
     - stripes in the job, read at job_start_i
   * - abort_i
     - in
     - pulse, ends the job at once
   * - idle_timeout_i
     - in
     - IDLE_TIMEOUT register, 0 disables
   * - stripe_grant_i, grant_tag_i, grant_buffer_i
     - in
     - a free record slot and coefficient stripe buffer are offered
   * - stripe_take_o
     - out
     - pulse, the offered slot and buffer are taken
   * - rec_write_o, rec_tag_o, rec_o
     - out
     - stripe record written into slot rec_tag_o
   * - flag_set_o, flag_tag_o, fill_segments_o, fill_columns_o
     - out
     - flags and fill masks OR-ed into the record of flag_tag_o
   * - map_req_i, map_rsp_o
     - in, out
     - bad-pixel map access from the registers (``map_req_t``,
       ``map_rsp_t``), see Bad-pixel map
   * - out_valid_o, out_ready_i, out_o
     - out
     - ``dwt_beat_t`` stream to the level-1 spectral stage
   * - job_active_o
     - out
     - a job is armed, receiving or still emitting
   * - ingest_idle_o
     - out
     - no job and nothing queued (STATUS bit 1)
   * - stat_discard_o, stat_fill_o, stat_drop_o
     - out
     - one-clock pulses, one per discarded sample, filled sample and
       dropped stripe
   * - drop_tagged_o, drop_tag_o
     - out
     - with stat_drop_o, whether the dropped stripe had a record and its tag,
       taken from the assembly in the drop's own clock because flag_set_o
       trails it
   * - stat_replaced_o
     - out
     - one-clock pulse per sample that took a neighbour's value
   * - log_valid_o, log_reason_o, log_stripe_o
     - out
     - error log event with its reason (``lmj_pkg::ingest_log_e``) and
       stripe number
   * - ecc_o
     - out
     - memory errors of the input FIFO and the bad-pixel map, an
       uncorrectable word tagged with the stripe that uses it

The sensor beat is registered once before the line check. Every event
output except stripe_take_o is registered, so it follows the beat it
describes by a few clocks. stripe_take_o is raised in the clock in which the
assembly takes the grant, and rec_write_o follows one clock later, in the
clock the stripe's first beat can leave the assembly at the earliest. The
beat leaves ingest six clocks after it leaves the assembly.

The assembly and the bad-pixel stage both set record flags, and in one clock
they can name two stripes. Their flags and fill masks are therefore OR-ed
into one pending entry per record tag, and one tag a clock is sent on
flag_set_o, in turn over the tags. A flag reaches control one to eight
clocks after the event. The fill of a sample is counted and flagged when the
beat leaves the bad-pixel stage, so stat_fill_o pulses at most once a clock
whether the fill was made by the assembly or by the stage.

Normal operation
----------------

After job_start_i the first beat with tuser starts the job at line 0. Beats
before it are discarded and counted. Every beat of a line is written into
the FIFO with its position implied by order. The assembly counts line (0 to
31 within the stripe), band and pixel, and emits each sample as

    data = sample - 8192

with the beat's position, the stripe's tag, ``first`` on line 0, band 0,
pixel 0 and ``last`` on line 31, band B-1, pixel 511. The assembly emits the
14-bit sample with a fill mark, and the bad-pixel stage applies the level
shift after any replacement. A stripe therefore always leaves whole and in
order, 32 x B x 512 beats.

When the assembly reaches the first position of a stripe with data to emit,
it looks at stripe_grant_i in that clock. With a grant, it takes the slot
and buffer and writes the record.

.. list-table:: Record written at stripe start
   :header-rows: 1

   * - Field
     - Value
   * - valid
     - 1
   * - job, bands, filter, mode, budget, quality_plane, cube_cap, layout,
       badpix
     - from job_rec_i
   * - stripe
     - stripe number in the job
   * - last_stripe
     - stripe = JOB_STRIPES - 1
   * - coef_buffer
     - grant_buffer_i
   * - stream_area
     - bit 0 of the stripe number
   * - flags, fill_segments, fill_columns
     - 0

After the job's last line has been received, beats are discarded and counted
until the next START. job_active_o falls once the last stripe has left the
output.

FIFO entries
------------

An entry is 19 bits, a kind and a 16-bit payload, so two entries fill one
38-bit word of the FIFO's RAM.

.. list-table::
   :header-rows: 1

   * - Kind
     - Payload
     - Meaning to the assembly
   * - sample
     - sample
     - emit the sample at the next position
   * - sample, fill band
     - sample
     - emit the sample, then fill to the end of the band-line
   * - fill, sample
     - sample
     - fill to the end of the current line, then emit the sample
   * - fill, sample, fill band
     - sample
     - both fills around the sample
   * - fill line
     - none
     - fill to the end of the current line
   * - abort
     - stripe number
     - the stripe is dropped from its current position on
   * - flag
     - bit 0 overlong, bit 1 extra band-lines
     - set the flag in the current stripe's record

Every entry except abort also carries bits 1:0 of the number of the stripe
it belongs to in payload bits 15:14, above the 14-bit sample. A line start
belongs to the stripe of its new line, so a fill, sample entry that ends the
last line of a stripe carries the next stripe. The assembly uses these bits
only to find the next stripe after an uncorrectable word (see Memory
errors).

Line faults
-----------

Faults are found by the line check and repaired in the stream, so the
output keeps its shape. A filled position carries 8192 before the level
shift, that is 0 at the output. Each filled sample sets the ``fill`` flag of
its stripe, the segment bit (band / 16) in fill_segments_o and the column
bit (pixel / 32) in fill_columns_o, and pulses stat_fill_o.

.. list-table::
   :header-rows: 1

   * - Condition
     - Detected by
     - Action
   * - early tlast
     - tlast before pixel 511
     - sample written with fill to the band-line end
   * - band-line longer than 512
     - no tlast on pixel 511
     - beats up to tlast discarded and counted, overlong flag once per
       line
   * - tuser before B band-lines
     - tuser inside an unfinished line
     - the new line's first sample carries fill of the old line's rest
   * - more than B band-lines
     - beats after a complete line without tuser
     - discarded and counted, extra_bands flag once per line
   * - IDLE_TIMEOUT clocks without a beat
     - counter of idle clocks inside an unfinished line
     - fill line entry, the line counts as complete
   * - tuser after the job's last line
     - line counter
     - fill line entry for an unfinished last line, the beat discarded

A beat that arrives after an idle-timeout fill and before the next tuser is
treated as an extra band-line.

Bad-pixel replacement
---------------------

The bad-pixel stage sits between the line assembly and the level shift and
works on the 14-bit samples. The assembly marks every position it fills, so
the stage tells received samples from fill. In a job whose record has
``badpix`` set, a received sample whose element is bad in the map is
replaced from the nearest good sample on each side within the same
band-line and at most four pixels away. A good sample is one received from
the sensor whose element is not bad. It keeps the value it was received
with, so a replaced value is never used as a neighbour. Filled positions
pass unchanged and are not counted, whatever their element. In a job
without the bit every sample passes unchanged and the map is not read.

.. list-table:: Bad received sample
   :header-rows: 1

   * - Good samples within four pixels
     - Value
     - Counted
   * - on both sides
     - mean of the nearest on each side, rounded down
     - stat_replaced_o
   * - on one side
     - the nearest on that side
     - stat_replaced_o
   * - none
     - 8192
     - stat_fill_o, with the fill flag and the segment and column bits of
       the position, as for any fill

The stage holds each beat until its four right-hand neighbours are held or
its band-line has ended, at pixel 511 or at a marker. It holds up to six
beats, and the last four samples it sent in the band-line with their good
marks. The oldest beat leaves once five are held, so at one beat a clock a
beat leaves ingest six clocks after it leaves the assembly, without a bubble
at band-line, line or stripe ends. The beats of a band-line that has ended
leave at one a clock without further input, so a job's last samples leave
on their own. The stage's input waits only while six beats are held, which
happens when the level-1 stage holds off the output, and while the map word
of the next beat has not arrived.

Map words are read ahead. Band b uses words 16b to 16b + 15 in pixel order,
so every line reads words 0 to 16B - 1 in order. The stage keeps two words,
that of the next input beat and the one after it, and reads a new word when
the beat at pixel 32k + 31 has used up the first. A read takes three clocks
and a word lasts at least 32, so a stripe never waits for the map. At job
start and after every marker the stage starts again at word 0, and the first
beat after a marker can wait up to six clocks for it, when a read was in
flight at the marker. A job of L lines without drops reads the map
16 x B x L + 2 times, because the two words after the job's last band-line
are read ahead as well.

Stripe starts, drops and markers pass through the stage in order. A marker
ends the band-line it cuts, so the beats held ahead of it are replaced from
the neighbours received before the cut.

Bad-pixel map
-------------

The map is 4,096 words of 32 bits in a single-port RAM behind
``lmj_ram_sp``, with SECDED check bits, 39 bits a word, which the wrapper
places in two 2,048 x 39 macros. Element (b, p) is bit p mod 32 of word
16b + p / 32. The stage reads it, and control writes and reads it for
BADPIX_DATA through map_req_i and map_rsp_o. The request is held until done.
It is taken in the first clock in which the stage does not read, the RAM
access is made in the next clock, and done pulses once, two clocks after the
access, so three clocks after the request when the engine is idle. The
stage's reads take the RAM first. Control raises requests only while the
engine is idle, so the two never meet, and an assertion checks this.

The map is not reset. The RAM's request and write enable come from flops of
the map block, and its address and write data from flops without reset that
are loaded when a request or a stage read is taken. A reset can therefore
only clear the request and write enable. A write that it cuts can spoil the
word being written and no other, whatever order the reset reaches the map
block and control's request register in, provided the two see it less than
one clock period apart.

.. list-table:: Map access
   :header-rows: 1

   * - Field
     - Meaning
   * - map_req_i.valid
     - access requested, held with the other fields until done
   * - map_req_i.write
     - 1 writes data at index, 0 reads the word at index
   * - map_req_i.index
     - word index, 0 to 4,095
   * - map_req_i.data
     - word to write
   * - map_rsp_o.done
     - one-clock pulse, the access is complete
   * - map_rsp_o.data
     - the word read, with done of a read

Drops
-----

A stripe that finds no grant at its start is dropped whole. Nothing of it is
emitted, its entries are read and thrown away, stat_drop_o pulses and the
error log gets reason 1 with the stripe number. The next stripe starts with
its own grant check.

If an entry of a stripe finds the FIFO full, the rest of that stripe is
dropped. The line check stops writing the stripe's entries and writes an
abort entry as soon as the FIFO has room. When the assembly reads it, it
emits a marker beat (``abort``, tag only) if the stripe had started with a
grant, sets the ``dropped`` flag in its record, pulses stat_drop_o and logs
reason 2. It then moves to the next stripe, which starts clean. Dropped
samples are not counted as discarded. The marker leaves the bad-pixel stage
behind the beats held there.

At the flight rate of 0.295 samples per clock, a line of 192 bands that
misses 96 band-lines needs 49,152 fill clocks, during which about 14,500
samples of the next line queue, so it passes without a drop. With 191
missing the fill takes 97,792 clocks, the FIFO overflows during the next
line and the stripe is dropped.

If the FIFO is still full when the next stripe begins, that stripe is
dropped as well and the abort entry names the later stripe. The assembly
then closes every stripe up to and including the one named, one per clock.
Each gets a marker if it had started with a grant, and each that was not
already dropped for want of a buffer is counted and logged with reason 2.

ABORT
-----

abort_i empties the FIFO, returns the line check to no job and ends the
assembly's job. A stripe that had started with a grant gets a marker beat
behind the beats already in the output queue. tready stays high and later
beats are discarded. The error log reason 7 is written by control.

abort_i also clears the bad-pixel stage's map words and turns replacement
off until the next job start. Beats that reach the stage after it are not
replaced. The beats already held keep their marks and are replaced from the
neighbours held, and all leave in order ahead of the marker, so the level-1
stage sees the aborted stripe without a gap.

Memory errors
-------------

The input FIFO marks both entries of a RAM word read with an uncorrectable
error. The assembly uses a marked entry with the kind it was read with,
except that a marked abort entry or an unused kind is taken as a plain
sample. A payload flip in an abort entry could otherwise close any number of
stripes. The stripe bits of a marked entry are ignored. A marked entry sets
``ecc_error`` in the record of the stripe it acts on, through flag_set_o
like the other stripe flags.

A flipped kind can fill more or fewer positions than the line check meant,
so the assembly can run ahead of the stripe's entries or fall behind them.
It gets back in step at the next stripe from the stripe bits of the
unmarked entries that follow, and never waits for entries that will not
come. The step of an entry is its stripe bits minus bits 1:0 of the stripe
being assembled, modulo 4.

.. list-table:: Getting back in step
   :header-rows: 1

   * - Condition
     - Action
   * - unmarked entry other than abort with step 1 or 2
     - fill to the end of the current stripe, then use the entry in the
       next stripe
   * - unmarked sample or fill entry with step 3
     - read and thrown away
   * - no job entry left (line check idle, FIFO empty) while the job still
       has positions, after a marked entry in the job
     - fill the job's remaining positions

A fill, sample entry with step 1 on the last line of a stripe is the normal
end of a short line, and its fill is the same as the table's. Every other
fill or discard of the table sets ``ecc_error`` on the stripe it is made
in. A discard at a stripe start flags the previous stripe, whose entries it
belongs to. These fills set the fill flag and masks and pulse stat_fill_o
like any other fill. Without a marked entry none of the table's cases can
occur, and an assertion checks this.

The stripe that a marked entry acts on is flagged. A stripe that starts
before an unmarked sample has followed the marked entry in its own stripe
is flagged as well, because the marked entry may have been its first entry
and its samples may then have moved. Every other stripe of the job is
emitted exactly as without the error, unless the marked entry may have been
an abort entry (see below). A marked sample whose kind was not
hit therefore leaves every other position of its stripe in place, while a
hit kind moves the stripe's later samples up to the stripe's end.

.. list-table:: Stripe a marked entry acts on
   :header-rows: 1

   * - Entry
     - Stripe flagged
     - Tag of the event, for the older entry
   * - sample, with or without fill
     - the stripe of each beat it produces, that is, of the sample and of
       the fill before or after it
     - the stripe the sample lands in
   * - abort or unused kind, used as a sample
     - the stripe the sample lands in
     - the same
   * - fill line
     - the stripe it fills
     - the same
   * - fill line at a line start
     - the stripe in progress
     - the same, none at a stripe start
   * - flag
     - the stripe whose record takes the flag
     - the same
   * - any entry of a stripe without a grant, an entry read after the job's
       last stripe
     - none, because no record takes it
     - none

Corrected words are reported on ecc_o at the RAM read. An uncorrectable word
is reported three clocks after its older entry leaves the FIFO, with the tag
given in the table. The event therefore follows the record write of a
stripe that starts with that entry, so control finds the stripe's job and
stripe number when it logs the error. The event also has no tag when
abort_i empties the FIFO before the older entry leaves it.

An abort entry that is marked is not acted on, so the stripes it names are
not dropped or logged with reason 2. They are emitted whole instead, from
the entries that follow and from fill. Because the stripe bits count modulo
4, the entries that follow can land in a wrong stripe without a step that
shows it once the abort entry named three or more stripes. The unit
therefore counts the abort entries written into the FIFO and not yet read
without a mark. The count is cleared by abort_i and at job start. When a
marked entry is used while the count is not zero, the entry may have been
an abort entry, and every stripe of the job that starts after it is flagged
``ecc_error``. Getting back in step is unchanged, so the job still ends on
its own. The rule also flags stripes that are exact, for example when the
abort entry was queued behind the marked entry and is read clean later.

The bad-pixel map reports on ecc_o as well, and its events are merged with
those of the input FIFO (``lmj_ecc_merge``), which keeps the tags of both in
one clock. A corrected word is counted at the read, whether the stage or the
registers read it.

.. list-table:: Uncorrectable map word
   :header-rows: 1

   * - Read by
     - Effect
     - Event
   * - the stage, word used
     - none of its 32 elements is replaced in the band-line that uses it;
       ``ecc_error`` set in the stripe's record through flag_set_o
     - when the first beat that used the word leaves the stage, with that
       beat's tag
   * - the stage, word read ahead and not used (dropped at a marker, at
       abort_i or at the next job start)
     - none
     - when the word is dropped, without a tag
   * - the registers
     - the word is returned as read
     - with done, without a tag

Each read counts once, so a word that stays broken counts once in every line
of a job that uses it. Events of the FIFO and of the map in one clock count
once, as the events of one source do.

Verification
------------

The testbench in ``dv/ingest`` builds the sensor stream from a list of line
descriptions and, from the same descriptions, a model of the job written
from the interface chapter: the expected sample or fill at every position of
every line, the flags and fill masks of every stripe, the discard count, the
dropped stripes and the error log. For a job with ``badpix`` the bench
applies the replacement rule to that model, from a map that it writes
through map_req_i, and also predicts the replaced and filled counts. It acts as control, offering grants with
rotating tags and buffers and collecting records and flags. Every output
beat is checked against the model in order (position, data, tag, first,
last), and each job ends with checks of the records, flags, fill masks,
counters, the error log and the return to idle.

.. list-table::
   :header-rows: 1

   * - Run
     - Jobs
   * - 1
     - clean lines at 16 bands with samples before START, before the first
       tuser and after the job; no grant for the middle of three stripes;
       reset in mid-line and a clean job after it; one job of 16 bands at
       the flight rate with every line fault (short and long band-lines at
       the first, middle and last band, missing band-lines down to one,
       extra band-lines, idle timeout in the middle and on the last sample);
       a job whose last line stops mid-band, closed by the idle timeout
       alone
   * - 2
     - clean lines at 192 bands; 96 of 192 band-lines missing on two lines
       at the flight rate, no drop; one line of 192 with 191 missing, the
       stripe dropped with a marker and the next stripe clean
   * - 3
     - four jobs of three stripes at 16 bands, each with two payload bits
       flipped in one FIFO word that is read while the stripe before it is
       still assembled: the first word of stripe 1, the same with no grant
       for stripe 1, the word across the start of stripe 1, and the word
       holding the overlong flag of line 40. The samples count the job's
       positions, so the bench traces the word to its place in the job. The
       flipped sample is checked as read, every other position exactly, and
       the stripe flags, the uncorrectable events and the stripe they name
       against the rules above
   * - 4
     - nine jobs of three stripes at 16 bands, each with two bits flipped in
       the word holding the one entry of a given kind, so that it is read
       as another kind: a sample read as a flag (in stripe 1 and in the
       last stripe), sample and band fill, fill and sample, and both fills
       read as a sample, a fill line read as a sample (in stripe 1 and in
       the last stripe), a flag read as an abort, and the abort entry of an
       overflow late in stripe 1 read as a flag. Each job must end without
       ABORT, with every stripe emitted whole and in place, the stripe of
       the entry flagged, the next stripe exact unless flagged, every other
       stripe exact and unflagged, and one uncorrectable event logged with
       the entry's stripe
   * - 5
     - two jobs of seven stripes at 16 bands, each with an overflow late in
       stripe 1 that drops three and four stripes in a row, and two bits
       flipped in the word of its abort entry so that the entry is read as
       a flag and as a sample. Each job must end without ABORT and without a
       marker, with every stripe emitted whole and in place, stripe 1
       flagged, every later stripe exact or flagged, and one uncorrectable
       event logged with stripe 1
   * - 6
     - a map write and read in the first clock after reset; the whole map
       written and words 0, 4,095 and others read back, done once each; a
       directed map at 16 bands (bad pixels 0, 1, 510 and 511, runs of 1 to
       9, a whole bad band-line, a run across a word edge, elements inside
       and next to the fill of a short band-line, missing band-lines, an
       early tlast and an idle timeout) in a job of two stripes; the same
       map with the bit clear, no map read on the RAM port; two jobs back to
       back with the bit set and a beat every clock, with no gap between the
       first and last output beat, a fixed delay through the stage and
       16 x B x L + 2 map reads; a stripe without a grant; a stripe dropped
       by overflow; a word with two flipped bits, unreplaced and one tagged
       event and log entry per line, then read through the port as read and
       logged without a tag; a word with one flipped bit, replaced as
       written and counted once a line; ABORT and reset while the stage
       holds beats, each followed by a job with the bit set; a second map
       block alone, filled with random words and reset for one clock edge
       0 to 5 clocks into a write on its port while the request stays
       raised with other indices and data, then read back whole, every word
       but the one written unchanged and that one old or new
   * - 7
     - random maps with about one element in a hundred bad, in clusters of
       one to four pixels over one or two bands: three stripes of 16 bands
       at the flight rate with line faults and a stalling output, and two
       stripes of 64 bands

``make test-ingest`` runs all seven in Verilator with line coverage, and
``make test-ingest-sim`` runs all but the second in the four-state
simulator.
