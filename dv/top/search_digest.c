/* Search for an attest digest with e >= n */

#include <openssl/evp.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* The digest is the ASCII prefix, zero bytes up to byte 23 and a 64-bit counter,
 * least significant byte first, in bytes 24 to 31. M is zero. Every e whose first
 * four bytes are all ones is printed with its digest in LABEL words, and the case
 * generator keeps the one it finds whose e is at least n.
 *
 * Build:  cc -O2 -o search_digest dv/top/search_digest.c -lcrypto
 * Run:    ./search_digest PREFIX FIRST COUNT
 */

#define M_BYTES 32
#define D_BYTES 32
#define PREFIX_BYTES 24
#define REPORT_EVERY 0x10000000ULL

int main(int argc, char **argv) {
  unsigned char message[M_BYTES + D_BYTES];
  unsigned char e[32];
  uint64_t first;
  uint64_t count;
  EVP_MD *md;
  EVP_MD_CTX *ctx;

  if (argc != 4) {
    fprintf(stderr, "usage: %s PREFIX FIRST COUNT\n", argv[0]);
    return 2;
  }
  first = strtoull(argv[2], NULL, 0);
  count = strtoull(argv[3], NULL, 0);

  /* Fix M and the prefix */
  memset(message, 0, sizeof message);
  strncpy((char *)message + M_BYTES, argv[1], PREFIX_BYTES);
  md = EVP_MD_fetch(NULL, "SHA3-256", NULL);
  ctx = EVP_MD_CTX_new();
  if (md == NULL || ctx == NULL) {
    fprintf(stderr, "no SHA3-256\n");
    return 1;
  }

  for (uint64_t counter = first; counter < first + count; counter++) {
    /* Place the counter and hash */
    for (int i = 0; i < 8; i++) message[M_BYTES + PREFIX_BYTES + i] = (counter >> (8 * i)) & 0xff;
    EVP_DigestInit_ex2(ctx, md, NULL);
    EVP_DigestUpdate(ctx, message, sizeof message);
    EVP_DigestFinal_ex(ctx, e, NULL);

    /* Print a candidate as eight LABEL words and its e */
    if (e[0] == 0xff && e[1] == 0xff && e[2] == 0xff && e[3] == 0xff) {
      printf("digest");
      for (int w = 0; w < 8; w++) {
        const unsigned char *b = message + M_BYTES + 4 * w;
        printf(" %08x", (unsigned)(b[0] | b[1] << 8 | b[2] << 16 | (uint32_t)b[3] << 24));
      }
      printf(" # e ");
      for (int i = 0; i < 32; i++) printf("%02x", e[i]);
      printf("\n");
      fflush(stdout);
    }
    if ((counter - first) % REPORT_EVERY == 0) {
      fprintf(stderr, "searched %llu digests\n", (unsigned long long)(counter - first));
    }
  }
  EVP_MD_CTX_free(ctx);
  EVP_MD_free(md);
  return 0;
}
