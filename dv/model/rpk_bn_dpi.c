#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/bn.h>
#include <openssl/crypto.h>
#include <openssl/err.h>

// Hex strings in and out, most significant digit first. A returned string
// stays valid until the next call that returns one.

#define RPK_HEX_MAX 2200

// Verilator compiles this file as C++, and the imports need C linkage
#ifdef __cplusplus
extern "C" {
#endif

static char result_buffer[RPK_HEX_MAX];
static BN_CTX *bn_context;

// HELPERS
static BN_CTX *context(void) {
  if (bn_context == NULL) bn_context = BN_CTX_new();
  return bn_context;
}

static BIGNUM *from_hex(const char *hex) {
  BIGNUM *value = NULL;
  if (hex == NULL || hex[0] == '\0') {
    value = BN_new();
    BN_zero(value);
    return value;
  }
  if (BN_hex2bn(&value, hex) == 0) {
    fprintf(stderr, "rpk_bn_dpi: bad hex string '%s'\n", hex);
    abort();
  }
  return value;
}

static const char *to_hex(const BIGNUM *value) {
  char *hex = BN_bn2hex(value);
  if (hex == NULL || strlen(hex) >= RPK_HEX_MAX) {
    fprintf(stderr, "rpk_bn_dpi: result too long\n");
    abort();
  }
  strcpy(result_buffer, hex);
  OPENSSL_free(hex);
  return result_buffer;
}

// Minimal signed-digit recoding, one digit per bit position from bit 0.
// Returns the digit count and writes digits (-1, 0, +1) into the array.
static int naf_digits(const BIGNUM *exponent, signed char *digits, int capacity) {
  BIGNUM *rest = BN_dup(exponent);
  int count = 0;
  while (!BN_is_zero(rest)) {
    int digit = 0;
    if (BN_is_odd(rest)) {
      int low2 = BN_is_bit_set(rest, 1) ? 3 : 1;
      digit = (low2 == 1) ? 1 : -1;
      if (digit == 1)
        BN_sub_word(rest, 1);
      else
        BN_add_word(rest, 1);
    }
    if (count >= capacity) {
      fprintf(stderr, "rpk_bn_dpi: exponent too long for recoding\n");
      abort();
    }
    digits[count++] = (signed char)digit;
    BN_rshift1(rest, rest);
  }
  BN_free(rest);
  return count;
}

// ARITHMETIC
int rpk_bn_cmp(const char *a, const char *b) {
  BIGNUM *x = from_hex(a);
  BIGNUM *y = from_hex(b);
  int result = BN_cmp(x, y);
  BN_free(x);
  BN_free(y);
  return result;
}

int rpk_bn_num_bits(const char *a) {
  BIGNUM *x = from_hex(a);
  int result = BN_num_bits(x);
  BN_free(x);
  return result;
}

int rpk_bn_is_odd(const char *a) {
  BIGNUM *x = from_hex(a);
  int result = BN_is_odd(x);
  BN_free(x);
  return result;
}

int rpk_bn_popcount(const char *a) {
  BIGNUM *x = from_hex(a);
  int bits = BN_num_bits(x);
  int count = 0;
  for (int i = 0; i < bits; i++) count += BN_is_bit_set(x, i);
  BN_free(x);
  return count;
}

const char *rpk_bn_mask_bits(const char *a, int nbits) {
  BIGNUM *x = from_hex(a);
  if (nbits <= 0)
    BN_zero(x);
  else if (BN_num_bits(x) > nbits)
    BN_mask_bits(x, nbits);
  const char *hex = to_hex(x);
  BN_free(x);
  return hex;
}

const char *rpk_bn_mod_mul(const char *a, const char *b, const char *n) {
  BIGNUM *x = from_hex(a);
  BIGNUM *y = from_hex(b);
  BIGNUM *m = from_hex(n);
  BIGNUM *r = BN_new();
  BN_mod_mul(r, x, y, m, context());
  const char *hex = to_hex(r);
  BN_free(x);
  BN_free(y);
  BN_free(m);
  BN_free(r);
  return hex;
}

// 0^0 is 1, as BN_mod_exp gives for any modulus above 1
const char *rpk_bn_mod_exp(const char *a, const char *e, const char *n) {
  BIGNUM *x = from_hex(a);
  BIGNUM *y = from_hex(e);
  BIGNUM *m = from_hex(n);
  BIGNUM *r = BN_new();
  BN_mod_exp(r, x, y, m, context());
  const char *hex = to_hex(r);
  BN_free(x);
  BN_free(y);
  BN_free(m);
  BN_free(r);
  return hex;
}

const char *rpk_bn_mod(const char *a, const char *n) {
  BIGNUM *x = from_hex(a);
  BIGNUM *m = from_hex(n);
  BIGNUM *r = BN_new();
  BN_nnmod(r, x, m, context());
  const char *hex = to_hex(r);
  BN_free(x);
  BN_free(m);
  BN_free(r);
  return hex;
}

// Garner recombination from the slot's own CRT values, so a key with a wrong
// dp or dq gives the wrong result the engine would compute.
const char *rpk_bn_crt(const char *m, const char *p, const char *q, const char *dp,
                       const char *dq, const char *qinv) {
  BIGNUM *x = from_hex(m);
  BIGNUM *bp = from_hex(p);
  BIGNUM *bq = from_hex(q);
  BIGNUM *bdp = from_hex(dp);
  BIGNUM *bdq = from_hex(dq);
  BIGNUM *bqinv = from_hex(qinv);
  BIGNUM *mp = BN_new();
  BIGNUM *mq = BN_new();
  BIGNUM *mq_p = BN_new();
  BIGNUM *h = BN_new();
  BIGNUM *r = BN_new();
  BN_CTX *ctx = context();

  BN_mod_exp(mp, x, bdp, bp, ctx);
  BN_mod_exp(mq, x, bdq, bq, ctx);
  BN_nnmod(mq_p, mq, bp, ctx);
  BN_mod_sub(h, mp, mq_p, bp, ctx);
  BN_mod_mul(h, h, bqinv, bp, ctx);
  BN_mul(r, bq, h, ctx);
  BN_add(r, r, mq);
  const char *hex = to_hex(r);

  BN_free(x);
  BN_free(bp);
  BN_free(bq);
  BN_free(bdp);
  BN_free(bdq);
  BN_free(bqinv);
  BN_free(mp);
  BN_free(mq);
  BN_free(mq_p);
  BN_free(h);
  BN_free(r);
  return hex;
}

const char *rpk_bn_gcd(const char *a, const char *b) {
  BIGNUM *x = from_hex(a);
  BIGNUM *y = from_hex(b);
  BIGNUM *r = BN_new();
  BN_gcd(r, x, y, context());
  const char *hex = to_hex(r);
  BN_free(x);
  BN_free(y);
  BN_free(r);
  return hex;
}

// Empty string when a has no inverse modulo n
const char *rpk_bn_mod_inv(const char *a, const char *n) {
  BIGNUM *x = from_hex(a);
  BIGNUM *m = from_hex(n);
  BIGNUM *r = BN_new();
  const char *hex;
  ERR_set_mark();
  if (BN_mod_inverse(r, x, m, context()) == NULL) {
    result_buffer[0] = '\0';
    hex = result_buffer;
  } else {
    hex = to_hex(r);
  }
  ERR_pop_to_mark();
  BN_free(x);
  BN_free(m);
  BN_free(r);
  return hex;
}

// SIGNED-DIGIT EXPONENT
int rpk_bn_naf_weight(const char *e) {
  BIGNUM *x = from_hex(e);
  int capacity = BN_num_bits(x) + 2;
  signed char *digits = (signed char *)malloc(capacity);
  int count = naf_digits(x, digits, capacity);
  int weight = 0;
  for (int i = 0; i < count; i++) weight += (digits[i] != 0);
  free(digits);
  BN_free(x);
  return weight;
}

// Returns 1 when the right-to-left signed-digit run needs the plain-binary
// rerun: some digit is negative and D, the product of base^(2^i) over the
// negative digits, shares a factor with n.
int rpk_bn_naf_rerun(const char *base, const char *e, const char *n) {
  BIGNUM *x = from_hex(e);
  BIGNUM *square = from_hex(base);
  BIGNUM *m = from_hex(n);
  BIGNUM *d = BN_new();
  BIGNUM *g = BN_new();
  int capacity = BN_num_bits(x) + 2;
  signed char *digits = (signed char *)malloc(capacity);
  int count = naf_digits(x, digits, capacity);
  int negatives = 0;
  int rerun = 0;

  BN_one(d);
  BN_nnmod(square, square, m, context());
  for (int i = 0; i < count; i++) {
    if (digits[i] < 0) {
      BN_mod_mul(d, d, square, m, context());
      negatives++;
    }
    BN_mod_sqr(square, square, m, context());
  }
  if (negatives > 0) {
    BN_gcd(g, d, m, context());
    rerun = !BN_is_one(g);
  }

  free(digits);
  BN_free(x);
  BN_free(square);
  BN_free(m);
  BN_free(d);
  BN_free(g);
  return rerun;
}

#ifdef __cplusplus
}
#endif
